BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/top/top.f
BENCH_MODULE := test_top
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_top

# Only the first test of a simulation resets the design out of its random start state, so the
# tests of reset behaviour run alone to get that state.
BENCH_ALONE := first_cycle_after_reset dr6_resets quiesce_before_reset l2_lookup_across_reset
