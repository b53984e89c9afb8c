BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/top/top.f
BENCH_MODULE := test_progress
BENCH_TIMEOUT := 900
