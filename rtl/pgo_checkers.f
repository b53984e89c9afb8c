rtl/checkers/pgo_itlb_checker.sv
rtl/checkers/pgo_dtlb_checker.sv
rtl/checkers/pgo_l1_checker.sv
rtl/checkers/pgo_l2tlb_checker.sv
rtl/checkers/pgo_ptw_checker.sv
rtl/checkers/pgo_pwc_checker.sv
rtl/checkers/pgo_own_checker.sv
rtl/checkers/pgo_own_cache_checker.sv
rtl/checkers/pgo_epoch_checker.sv
rtl/checkers/pgo_epoch_props.sv
rtl/checkers/pgo_sdn_checker.sv
rtl/checkers/pgo_axi_checker.sv
rtl/checkers/pgo_regs_checker.sv
rtl/checkers/pgo_fault_checker.sv
rtl/checkers/pgo_cover.sv
rtl/checkers/pgo_sdn_props.sv
rtl/checkers/pgo_missq_props.sv
rtl/checkers/pgo_top_checker.sv
