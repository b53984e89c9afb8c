BENCH_TOPLEVEL := pgo_sdn_tb
BENCH_FILELIST := dv/sdn/sdn.f
BENCH_MODULE := test_sdn
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_sdn

# Only the first test of a simulation resets the ring out of its random start state, so the
# tests of reset behaviour run alone to get that state.
BENCH_ALONE := reset_in_mid_shootdown quiesce_before_reset shootdown_after_reset
