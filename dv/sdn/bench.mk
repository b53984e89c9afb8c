BENCH_TOPLEVEL := pgo_sdn_tb
BENCH_FILELIST := dv/sdn/sdn.f
BENCH_MODULE := test_sdn
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_sdn
