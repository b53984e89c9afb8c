rtl/pgo_pkg.sv
rtl/pgo_ptw_pkg.sv
rtl/pgo_ptw_arb.sv
rtl/pgo_pwc.sv
rtl/pgo_ptw_gstage.sv
rtl/pgo_ptw_walker.sv
rtl/pgo_ptw_complete.sv
rtl/pgo_ptw.sv
rtl/checkers/pgo_ptw_checker.sv
rtl/checkers/pgo_pwc_checker.sv
dv/ptw/pgo_ptw_tb.sv
