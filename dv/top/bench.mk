BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/top/top.f
BENCH_MODULE := test_top
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_top
