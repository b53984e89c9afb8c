BENCH_TOPLEVEL := pgo_ptw_tb
BENCH_FILELIST := dv/ptw/ptw.f
BENCH_MODULE := test_ptw_scope,test_ptw
BENCH_TIMEOUT := 900
