BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/stress/stress.f
BENCH_MODULE := test_stress
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_top
