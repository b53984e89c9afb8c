-f rtl/pgo.f
-f rtl/pgo_checkers.f
dv/top/pgo_tb_ring.sv
dv/cover/pgo_range_cover.sv
