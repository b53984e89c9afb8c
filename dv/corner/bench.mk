BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/corner/corner.f
BENCH_MODULE := test_corner
BENCH_TIMEOUT := 900
