rtl/pgo_pkg.sv
rtl/pgo_l2_pkg.sv
rtl/pgo_ptw_pkg.sv
rtl/pgo_ram_2p.sv
rtl/pgo_l1_array.sv
rtl/pgo_l1_fill.sv
rtl/pgo_l1_answer.sv
rtl/pgo_l1_slots.sv
rtl/pgo_l1_miss.sv
rtl/pgo_l1_tlb.sv
rtl/pgo_itlb.sv
rtl/pgo_dtlb.sv
rtl/pgo_l2_array.sv
rtl/pgo_l2_super.sv
rtl/pgo_l2_missq.sv
rtl/pgo_l2_sweep.sv
rtl/pgo_l2_issue.sv
rtl/pgo_l2_sram.sv
rtl/pgo_l2_answer.sv
rtl/pgo_l2tlb.sv
rtl/pgo_pwc.sv
rtl/pgo_ptw_arb.sv
rtl/pgo_ptw_gstage.sv
rtl/pgo_ptw_walker.sv
rtl/pgo_ptw_complete.sv
rtl/pgo_ptw.sv
rtl/pgo_own_cache.sv
rtl/pgo_own.sv
rtl/pgo_epoch.sv
rtl/pgo_sdn_ring.sv
rtl/pgo_sdn_bump.sv
rtl/pgo_sdn_fence.sv
rtl/pgo_sdn.sv
rtl/pgo_axi.sv
rtl/pgo_regs.sv
rtl/pgo_fault.sv
rtl/pgo_top.sv
