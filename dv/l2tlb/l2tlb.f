rtl/pgo_pkg.sv
rtl/pgo_l2_pkg.sv
rtl/pgo_ram_2p.sv
rtl/pgo_l2_array.sv
rtl/pgo_l2_super.sv
rtl/pgo_l2_missq.sv
rtl/pgo_l2_sweep.sv
rtl/pgo_l2_issue.sv
rtl/pgo_l2_sram.sv
rtl/pgo_l2_answer.sv
rtl/pgo_l2tlb.sv
rtl/checkers/pgo_l2tlb_checker.sv
