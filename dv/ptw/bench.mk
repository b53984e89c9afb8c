BENCH_TOPLEVEL := pgo_ptw_tb
BENCH_FILELIST := dv/ptw/ptw.f
BENCH_MODULE := test_ptw,test_ptw_scope
BENCH_TIMEOUT := 900
