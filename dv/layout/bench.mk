BENCH_TOPLEVEL := pgo_tb_ring
BENCH_FILELIST := dv/top/top.f
BENCH_MODULE := test_top
BENCH_SOURCE := dv/top
BENCH_DEFINES := PGO_LAYOUT_SIZES
BENCH_TIMEOUT := 900
BENCH_RANDOM_START := pgo_top

# Only the first test of a simulation resets the design out of its random start state, so the
# test of reset behaviour runs alone to get that state.
BENCH_ALONE := first_cycle_after_reset

# The top-level tests at the layout sizes, where the L1s, walkers, walk caches and ownership
# cache are smaller. The list keeps the tests whose scenarios lean on those units, at about four
# CPU minutes.
BENCH_TESTS := \
	walk_modes fault_priority l1_hit_target fault_keeps_l1_entries outstanding_limit \
	random_traffic_all first_cycle_after_reset \
	dr1_table_read_across_reclaim dr2_context_switch_with_miss dr3_store_denied_no_loop \
	dr4_crossing_shootdowns dr5_fence_fragments dr8_dr10_misses_and_hits \
	nonuniform_fragments gstage_fault_on_table_read fence_kinds crossing_shootdowns_with_gvma \
	walk_across_bump partial_fence_overlap enclave_teardown_shared_page \
	out_of_range_skips_l2 alias_after_out_of_range out_of_range_across_bumps \
	l2_answer_cycle_hits l2_lookup_across_bump l2_lookup_across_csr_write \
	l2_held_answers_across_bump l2_hit_beside_walk_answers lc3_fill_lookup_same_set \
	rt3_waiting_answer_across_shootdown rt4_shootdown_waits_for_loaded_translation \
	csr_write_at_response_load reset_at_response_load \
	same_page_privilege_joins_walk same_page_order_after_failed_hit \
	own_reads_merge_in_flight own_free_entry_given_out own_invalid_region_made_uniform \
	own_free_entry_read_in_flight own_owned_entry_moved_with_bump \
	l2_hit_target fault_causes outcomes_by_access identifier_extremes refused_misses_under_sweeps

# Cases that cannot be set up here. Each fills the miss queue with 8 walks held in flight
# while another miss still finds a free L1 slot, and the layout sizes have 8 L1 slots in all
# (4 in each L1). A miss can still be refused here, when entries wait for the one fill
# register while their slots are answered and reused, and refused_misses_under_sweeps in the
# list above drives that case.
left_out_unreachable := l2_3_two_lanes_one_free_entry same_page_order_after_restart \
	same_page_order_stress

# A target of the full-size design. The refill interval of at most 16 cycles is set for four
# walkers, and two give about 25 cycles.
left_out_target := walk_throughput

# Run time. These lean on units that are the same at both sizes (the L2, the ring, the
# epochs, the register block, the AXI manager and the fault log), or run more cases of what the
# list above runs (fence_scopes beside fence_kinds, backpressure beside random_traffic_all),
# and dv/top runs them all at full size.
left_out_time := shootdown_idle_target shootdown_traffic_target reclaim_every_initiator dr9_epoch_wrap \
	shootdown_timeout early_node_announcement apb_registers axi_errors violation_log \
	dr6_resets quiesce_before_reset l2_lookup_across_reset backpressure fence_scopes \
	l2_lookup_across_fence napot_entry_written_during_lookup fill_pending_across_shootdown \
	lc1_clear_in_lookup_cycles lc2_super_fill_victim

BENCH_LEFT_OUT := $(left_out_unreachable) $(left_out_target) $(left_out_time)
