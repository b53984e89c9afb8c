# Units that make pnr lays out, and those laid out at the reduced sizes of the package

# The walkers' unit stays past 40,000 cells after layout even at the reduced
# sizes, so one walker (pgo_ptw_walker) is also laid out alone at full size.
PNR_UNITS ?= pgo_regs pgo_epoch pgo_fault pgo_axi pgo_sdn pgo_own pgo_itlb pgo_dtlb pgo_ptw pgo_ptw_walker pgo_l2tlb

# Past 40,000 cells at full size. The L2 TLB is not among them, because its
# 256 sets are fixed by the depth of the SRAM macros and no smaller size set
# brings it under that figure.
PNR_REDUCED_UNITS := pgo_itlb pgo_dtlb pgo_own pgo_ptw
PNR_REDUCED_DEFINE := PGO_LAYOUT_SIZES

# Wall-clock limit of one layout in seconds. The L2 TLB is laid out at full
# size (about 280,000 cells and 18 macros), and on four shared cores it had
# not finished its clock-tree repair after 40 minutes.
PNR_TIMEOUT_pgo_l2tlb := 10800
