BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/stress/stress.f
BENCH_MODULE := test_stress
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_top

# Only the first test of a simulation resets the design out of its random start state, so the
# test of resets in traffic runs alone to get that state.
BENCH_ALONE := reset_mid_random_traffic

# The stress tests run for about a minute each, so two to a simulation keep the load even.
BENCH_GROUP := 2
