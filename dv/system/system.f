-f rtl/pgo.f
-f rtl/pgo_checkers.f
dv/top/pgo_tb_ring.sv
dv/system/pgo_system_assert_ctrl.sv
dv/cover/pgo_range_cover.sv
