BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/system/system.f
BENCH_MODULE := test_system
BENCH_TIMEOUT := 900

# dr4_underflow turns the epoch assertions off while it runs, and if it failed midway they
# would stay off for the tests after it, so it runs alone.
BENCH_ALONE := dr4_underflow
