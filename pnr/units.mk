# Units that make pnr lays out, and those laid out at the reduced sizes of the package

# The walkers' unit stays past 40,000 cells after layout even at the reduced
# sizes, so it is also laid out in three pieces: one walker (pgo_ptw_walker)
# alone at full size, the walk caches (pgo_pwc) at the reduced sizes, and the
# rest of the unit (completion slots and arbiters) at the reduced sizes with
# the walkers and the walk caches cut out as ports.
pnr_all_units := pgo_regs pgo_epoch pgo_fault pgo_axi pgo_sdn pgo_own pgo_itlb pgo_dtlb pgo_ptw pgo_ptw_walker \
	pgo_pwc pgo_ptw_rest pgo_l2tlb

# A narrower PNR_UNITS lays out fewer units, but the report still takes
# every unit and fails on those not laid out in the same pass.
PNR_UNITS ?= $(pnr_all_units)

# Every layout's synthesis takes the SRAM macros, and so do the reference
# of its equivalence check and the report's reading of the packages.
PNR_DEFINES := PGO_SRAM_MACROS

# Past 40,000 cells at full size. The L2 TLB is not among them, because its
# 256 sets are fixed by the depth of the SRAM macros and no smaller size set
# brings it under that figure.
PNR_REDUCED_UNITS := pgo_itlb pgo_dtlb pgo_own pgo_ptw pgo_pwc pgo_ptw_rest
PNR_REDUCED_DEFINE := PGO_LAYOUT_SIZES

# The walk caches alone hold about 52,000 cells at full size, and the rest
# holds 41,657 after layout at full size.
PNR_TOP_pgo_ptw_rest := pgo_ptw
PNR_BOXES_pgo_ptw_rest := pgo_ptw_walker pgo_pwc

# The L2 TLB is laid out in four parts, because as a whole (about 280,000
# cells and 18 macros) its detailed routing had not finished after three
# hours. Each part is a module, and every lookup crosses a cut from or into
# a register. The SRAM side holds the channels, the grant, the sweep, the
# macros with their flop fields, the way compare and its outcome registers.
# The superpage array registers its picks and outcome, the answer stage
# holds the answer-cycle lanes and the miss queue, and the rest is the L2
# with the three others cut out as ports.
PNR_PARTS_pgo_l2tlb := pgo_l2_sram pgo_l2_super pgo_l2_answer pgo_l2tlb_rest
PNR_TOP_pgo_l2tlb_rest := pgo_l2tlb
PNR_BOXES_pgo_l2tlb_rest := pgo_l2_sram pgo_l2_super pgo_l2_answer

# Wall-clock limit of one layout in seconds
PNR_TIMEOUT_pgo_l2tlb := 10800
PNR_TIMEOUT_pgo_l2_sram := 10800
