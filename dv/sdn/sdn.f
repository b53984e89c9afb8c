rtl/pgo_pkg.sv
rtl/pgo_epoch.sv
rtl/pgo_sdn_ring.sv
rtl/pgo_sdn_bump.sv
rtl/pgo_sdn_fence.sv
rtl/pgo_sdn.sv
rtl/checkers/pgo_epoch_checker.sv
rtl/checkers/pgo_epoch_props.sv
rtl/checkers/pgo_sdn_checker.sv
rtl/checkers/pgo_sdn_props.sv
dv/sdn/pgo_sdn_tb.sv
