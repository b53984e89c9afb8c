BENCH_TOPLEVEL := pgo_l2tlb
BENCH_FILELIST := dv/l2tlb/l2tlb.f
BENCH_MODULE := test_l2tlb
