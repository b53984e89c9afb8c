BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/system/system.f
BENCH_MODULE := test_system
BENCH_TIMEOUT := 900
