Design review
=============

Before any design work, the architecture was reviewed independently by
working concrete cases through it. A second review of the architecture added
the cases R2-1 to R2-6. The walk-progress change of the architecture (WP-1 to
WP-4) was reviewed again against the specification, which added R3-1 to
R3-6. The three-cycle L2 lookup and the order of refused misses (L2-1 to L2-4
in the architecture's review) were reviewed once more against the
specification by working cases by hand, which added L2R-1 to L2R-9. The
change that lets a bump wait only for results already checked (L2-5 of the
architecture's review) was reviewed against the specification and the epoch
pipeline model, which added OWR-1 to OWR-7. The change that gives every
core response a register and drives the L2's SRAM pins from registers (RT-1
to RT-5 in the architecture's review) was reviewed against its specification
before any RTL was written, which added RS-1 to RS-8. The change that
registers the SRAM side's valid bits and the superpage picks in the address
cycle and times the L2's cuts against each part's own clock tree (LC-1 to
LC-5 in the architecture's review) was reviewed against its specification
before any RTL was written, which added LCR-1 to LCR-10. The change that
answers the misses of one page and context in order and lets misses that
differ only in privilege share a walk, and the change that keeps ownership
data naming no enclave out of the ownership cache and out of table reads
older than the check, were each reviewed before their RTL was written,
which added LO-1 and OF-1. The unit clock-tree timing change (UC-1 to UC-5
in the architecture's review) times every port of a unit against its own
clock, and UC-4 and UC-5 are not built yet. Each row gives the failing case,
its severity, the fix now in the design and the test or run that covers it.

A test named as bench: test runs in ``make test``, and alone with ``make bench
BENCH_NAME=bench TESTCASE=test``. The protocol models run in ``make model``
and the proofs in ``make formal``. The checkers' assertions run in every
bench whose file list binds them.

.. list-table::
   :header-rows: 1
   :widths: 8 34 9 31 18

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - An ownership read in flight across a reclaim returns the old word after
       the bump's cache flush, fills the cache, and the restarted walk grants
       the reclaimed page under the new epoch.
     - critical
     - A table read in flight when a bump takes effect, or returning in its
       broadcast cycle, is marked. It fills nothing and takes no merge, and
       the checks waiting on it are judged by their marks when they end (see
       OWR-1 and OWR-2). An ownership-register write still makes every table
       read and check in flight stale. Stale data fills nothing and answers
       nothing, the check is sent again, and nothing merges onto a stale read.
     - top: dr1_table_read_across_reclaim; system:
       stale_walk_across_shootdown (the read is held across EPOCH_BUMP and
       SHOOTDOWN, DONE comes while it is held, and the load is denied after
       its release and after DONE); ``make formal``: pgo_own
   * - DR-2
     - Misses merged by page alone give the host the enclave's page and key
       after an enclave exit, or one ASID's page to another.
     - critical
     - A miss slot captures the whole translation context, slots merge only on
       an identical context, and a refill answers only the slots it matches.
     - top: dr2_context_switch_with_miss
   * - DR-3
     - A store denied by a cached read-only entry circles between L1 and L2,
       because the L2 hit refills the same entry.
     - critical
     - A denied hit carries a force-walk flag that makes the L2 ignore its
       hits,
       the walk result is judged per request, and a fill overwrites a matching
       entry.
     - top: dr3_store_denied_no_loop; L1 and L2 checkers: no two identical
       entries in one array
   * - DR-4
     - A second bump of an enclave overwrites the previous counter, so DONE is
       reported with accesses outstanding and later tokens underflow.
     - critical
     - A bump adds the current counter into the previous one, and a bump
       into epoch 0 or 128 waits for the previous counter to drain. The
       epoch pipeline model showed that waiting at the wrap alone lets a tag
       alias. The ports stop before 255 outstanding, and an underflowing
       token is dropped and flagged.
     - ring-and-epoch and epoch pipeline models (``make model``); top:
       dr4_crossing_shootdowns; system: dr4_bump_then_shootdown,
       dr4_crossing_same_enclave, dr4_outstanding_limit, dr4_underflow
   * - DR-5
     - An address fence clears only the fragment of a larger leaf at its
       address, and the other fragments survive.
     - major
     - Entries record their stage-1 leaf size and address fences match at it.
       The L2 array sweeps while it may hold fragments, and hfence.gvma is
       VMID-wide.
     - top: dr5_fence_fragments; l2tlb: address_fence_fragments
   * - DR-6
     - A reset instance restarts its counters while old accesses are in
       flight, and a stale acknowledgment completes a new shootdown.
     - critical
     - The instance is reset only with its core. It announces itself after
       reset, every node drops its pending command and acknowledgment, and it
       initiates nothing until the announcement returns.
     - ring-and-epoch model (``make model``); top: dr6_resets; system:
       dr6_reset_mid_shootdown, dr6_reset_with_outstanding,
       dr6_shootdown_first_cycle, dr6_stale_ack_after_initiator_reset
   * - DR-7
     - Walkers held to the end of each walk and four PTE read IDs give one
       refill per 20 to 24 cycles.
     - critical
     - A walker is released once the final host physical address is known, a
       completion slot finishes the data-page check and fill, reads share
       eight IDs, and the L1s have 4 and 8 miss slots.
     - top: walk_throughput; ptw: test_walk_throughput
   * - DR-8
     - A single-port L2 array serves one probe a cycle, so three misses in one
       cycle or a 64 KiB probe miss the L2-hit target.
     - critical
     - Dual-port macros give two probes a cycle, the lookup comes before a
       miss-queue entry is taken, and a miss that finds the queue full returns
       to its slot.
     - top: l2_hit_target, dr8_dr10_misses_and_hits; l2tlb:
       hit_latency_three_channels, hit_latency_queue_full
   * - DR-9
     - An epoch wrap sweeps the L2 array for about 260 cycles and breaks the
       48-cycle shootdown target.
     - critical
     - Each L2 entry's owner is kept in flops, so a bump clears the enclave at
       every level in one cycle. Entries hold no epoch.
     - top: dr9_epoch_wrap; system: idle_shootdown_target,
       epoch_wrap_outstanding
   * - DR-10
     - A refilled miss and a later hit need the port's single response slot in
       the same cycle.
     - major
     - A port drops ready in the cycle before it answers a missed request, and
       requests waiting on one page are answered one a cycle.
     - top: dr8_dr10_misses_and_hits, l1_hit_target
   * - R2-1
     - Four misses that find the miss queue full retry every few cycles, and in
       sets flagged for 64 KiB pages they take both SRAM ports, so no fill gets
       a port, the queue never drains and the core hangs.
     - critical
     - A miss refused by a full queue stays parked in its L1 slot and is sent
       again only after a miss-queue entry has been freed.
     - l2tlb: hit_latency_queue_full (the parked slot is sent again only after
       the freed pulse); top: l2_hit_target while the queue is full; stress:
       retried_misses_napot_sets (twelve misses in 64 KiB-flagged sets with the
       queue full, at 40 and 200 cycles and under read backpressure)
   * - R2-2
     - After a partial fence a 4 KiB entry and a newer 2 MiB entry both match
       one address, and an AND-OR hit multiplexer merges their physical
       addresses, owners and keys into a translation that never existed.
     - critical
     - Every lookup selects exactly one matching entry by fixed priority, in
       the L1s and across the L2 ways, probes and superpage array.
     - top: partial_fence_overlap; corner: overlap_l1_partial_fence and
       overlap_l2_partial_fence (both the older and the newer entry answered,
       never a mix; which entry position each one takes is varied by the fill
       order and not observed)
   * - R2-3
     - A teardown of enclave 5 clears only entries owned by 5, so its entry for
       a host-shared page survives and the next tenant with ID 5 hits it.
     - critical
     - A bump clears every entry whose owner or requester is the enclave.
       Counting stays by owner, because a reclaim bumps the previous owner,
       whose counter covers every access to its pages.
     - top: enclave_teardown_shared_page; l2tlb:
       bump_clears_owner_and_requester
   * - R2-4
     - A node released from reset before its neighbours loses its
       announcement in a node still in reset and can never initiate a
       shootdown.
     - major
     - The node sends its announcement again every 64 cycles until one copy
       returns.
     - top: early_node_announcement; system: dr6_staggered_release
   * - R2-5
     - An asynchronous reset of one node can change a ring message in the
       cycle that a running neighbour captures it, so a corrupted
       acknowledgment completes the wrong shootdown.
     - critical
     - A quiesce input, asserted ahead of the reset, holds the node's ring
       output empty.
     - top: quiesce_before_reset; system: dr6_quiesce_before_reset (ring output
       checked empty in every cycle of reset and quiesce). The metastability
       itself is not visible in RTL simulation.
   * - R2-6
     - Three simultaneous misses that hit 64 KiB entries need six probes, and
       the third L1 refill lands in t+5.
     - major
     - The L1 is written directly from the L2 compare, so the third lookup,
       compared in t+4, refills by the end of t+4.
     - top: l2_hit_target (three ports missing in one cycle, answered by t+5);
       l2tlb: hit_latency_three_channels
   * - WP-1
     - Host bumps every few tens of cycles, while a monitor hands host pages
       out, flush the ownership cache and drop the check in flight, which
       needs two reads, so a walk of enclave 7 that depends on nothing the
       monitors touch never finishes.
     - major
     - A bump waits until every result checked before it has reached the
       core, and no check starts or steps in its first pass meanwhile. Checks
       in progress are marked and judged when they end (L2-5), and a check
       sent again once is waited for rather than discarded again.
     - progress: handout_storm_latency40, handout_storm_latency200 (every
       walk of the nine mode pairs finishes on all four nodes, none
       restarted, worst walk, bump wait and DONE printed); sdn:
       bump_waits_for_busy; the epoch checker's bounded-wait assertion and the ownership
       checker's empty-pipeline-at-bump assertion in every bench
   * - WP-2
     - Deferring bumps and fences behind protected walks holds a SHOOTDOWN of
       an enclave with nothing outstanding behind a cold host walk, and the
       VM's own sfence.vma as long.
     - major
     - Nothing defers bumps or fences beyond the check window of WP-1, and
       fences are carried out while a bump waits.
     - progress: shootdown_targets_with_walks, other_context_fences; sdn:
       bump_waits_for_busy (fences done while a bump waits)
   * - WP-3
     - Protection passed from walk to walk holds the node's own shootdown
       part for about three cold walks.
     - major
     - Protection is gone. Staleness is scoped by context and requester
       instead.
     - progress: handout_storm_latency40 and handout_storm_latency200 (DONE
       latency of the storm printed)
   * - WP-4
     - A walk's completion or refill, released after its walker, is made
       stale by the next bump, so its slot starts a new walk.
     - major
     - Host bumps stale no walk, a bump of enclave E stales only walks of
       requester E, and a bump waits for checked results to reach the core.
     - progress: enclave_bump_spares_host_walks, handout storms (walks
       restarted counted at the memory model, zero for every walk outside a
       bumped enclave); ptw: host_bump_restarts_nothing,
       requester_bump_restarts_walk, fence_of_other_context_keeps_walk,
       covering_fence_restarts_walk
   * - R3-1
     - A walk result delivered to the L1 while its L2 fill still waits for a
       free SRAM port is written after a bump of its owner has cleared the
       owner's entries, so the reclaimed page hits in the L2 after DONE.
     - critical
     - A pending L2 or superpage fill is dropped by any bump or invalidation
       in the cycle it takes effect, so it never outlives one.
     - l2tlb: bump_clears_owner_and_requester, random_traffic (fills,
       bumps and invalidations checked against the model); top:
       enclave_teardown_shared_page; progress:
       waiting_fill_dropped_by_bump_and_fence (lookups hold both RAM ports
       while a bump of the owner, then a fence of the address, meets the
       waiting fill, seen by the cover points cover_bump_drops_waiting_fill
       and cover_inval_drops_waiting_fill)
   * - R3-2
     - A host bump clears no walk-cache entry, so after a host page that held
       a host page table is handed to enclave 5, host walks keep reading it
       through a cached stage-1 pointer with key 0 and no check.
     - critical
     - A bump of any enclave, the host included, clears the stage-1
       walk-cache entries of that requester. Walks in flight are not
       restarted by a host bump.
     - ptw: host_bump_restarts_nothing (no walk restarted, and a second host
       walk reads every stage-1 level again); progress: the handout storms
       (walks finish with the host's entries cleared at every host bump)
   * - R3-3
     - An ownership-register write during a bump wait makes the check in
       flight stale. If the checker sent it back to the walker, the hold
       would refuse it and the bump would never take effect.
     - minor
     - A stale check stays in the checker, which replays its reads itself,
       hold or not. The bound on the wait counts from the write.
     - ``make formal``: pgo_own; sdn: bump_waits_for_busy
   * - R3-4
     - While a bump waits, walkers that hit in the walk caches keep producing
       page faults, which need no check, and each one keeps a busy signal
       high for a few cycles, so the wait has no bound.
     - major
     - A fault taken by a completion slot while the hold is up is held there,
       and counts as no busy, until the bump has taken effect.
     - ptw: test_epoch_hold
   * - R3-5
     - An ownership check in progress when a shootdown's bump arrives holds
       the bump for about two memory reads, so DONE comes later than 48
       cycles after the write, or than 8 cycles after the last token.
     - major
     - A bump no longer waits for a check in its first pass (L2-5), so the
       targets hold with checks in progress. The one wait left is for a check
       that an earlier bump sent again.
     - progress: shootdown_targets_with_walks (both figures asserted with
       checks in progress at every node, at 40 and 200 cycles of memory
       latency)
   * - R3-6
     - The specification pointed to a bound on the bump wait that it did not
       give, and the architecture's two reads hold only for one check.
     - minor
     - The interface specification states the bound by the number of checks
       sent again that are in progress when the bump enters its wait.
     - sdn: bump_waits_for_busy; the wait-bound assertions of the epoch and
       top checkers
   * - L2-1
     - A store waiting on a load's L2 lookup is answered with it, while the
       store port, whose ready was high, also answers a new hit in that
       cycle. A held answer can then be passed over by hits for ever.
     - hang
     - A port drops ready in every cycle before one in which any of its
       slots can be answered, including slots that wait on another port's
       lookup, and answers go out one a cycle.
     - stress: l2_1_same_page_misses_in_hit_stream; the L1 checker's
       one-response-per-port assertion
   * - L2-2
     - With the queue full, refused misses that need both probes resend in
       turn, hold both SRAM ports every cycle, and starve the fills that
       would free an entry.
     - hang
     - A refused slot sends nothing until it is woken for a kept entry, and
       a fill or sweep step that has waited four cycles is granted its ports
       ahead of lookups.
     - stress: l2_2_full_queue_napot_sets; l2tlb:
       refused_slots_leave_ports_to_fills
   * - L2-3
     - With one entry free, two lanes that miss on one page in one cycle
       both see the free entry in the compare cycle. One takes it, and the
       other can neither join nor take and is never resent.
     - hang
     - The compare cycle registers only hit or miss. The answer cycle
       decides join, take or refuse from registers, with the other lane's
       decision and the cycle's freed entries forwarded.
     - top: l2_3_two_lanes_one_free_entry; l2tlb: one_free_entry_two_lanes
   * - L2-4
     - Refused fetch P, load P and store Q. The entry kept for the load is
       never released when the load joins the fetch's walk, so every later
       miss is refused.
     - hang
     - The first answer to a woken slot's lookup that does not take the kept
       entry (a hit, a join, a stale lookup) passes it to the next refused
       miss, or frees it.
     - stress: l2_4_kept_entry_passed_on_join; l2tlb:
       refused_misses_served_in_order; the L2 checker's kept-entry
       assertions
   * - L2R-1
     - Three L2 hits of one load page answer one a cycle, and a bump takes
       effect after the first. The third goes out two cycles after the bump
       with the new epoch, so a shootdown can complete while it is
       outstanding. A flush fence meets the same gap.
     - critical
     - A bump drops every held answer that came from an L2 hit, and a taken
       invalidation drops every held answer whose slot context it covers.
       The slots are looked up again.
     - top: l2_held_answers_across_bump, l2_lookup_across_bump,
       l2_lookup_across_fence; the L1 checker
   * - L2R-2
     - A fetch misses on page P and joins walk W in the cycle of W's
       announcement, which was registered without it, so the fetch waits
       for a result that has already gone.
     - hang
     - A walk takes joins up to its completion cycle and the announcement
       carries them. A later miss of its page starts a walk of its own or is
       refused.
     - l2tlb: miss_in_announcement_cycle, and random_traffic with the masks
       of every announcement and delivery checked against the model; the
       miss-queue proof
   * - L2R-3
     - A covering fence taken in a walk result's announcement cycle, with no
       fence in its delivery cycle, lets the L1 install a translation that
       began before the fence after the fence is done.
     - critical
     - The L1 drops a walk result when a covering invalidation is taken in
       its announcement or its delivery cycle, and the slot is looked up
       again.
     - top: l2_lookup_across_fence; the L1 checker
   * - L2R-4
     - A lookup resent after a stale answer hits an entry that a running
       ASID sweep has not reached yet, and the L1 keeps it after the fence is
       done.
     - critical
     - While a probe or sweep runs, every compare cycle treats the entries
       that it covers as invalid, until its last clear is in the valid bits.
     - l2tlb: sweep_blocks_covered_hits; the L2 checker's
       sweep_covered_no_hit assertion
   * - L2R-5
     - An L2 hit of the three-miss case, or one behind four older answers of
       its port, goes out behind them, after t+5.
     - target missed
     - An L2 hit goes out in its answer cycle ahead of held answers and walk
       results. Two L2 hits of one port in one answer cycle go out in two
       cycles, the older first.
     - top: l2_hit_target, l2_answer_cycle_hits, l2_hit_beside_walk_answers
       (an L2 hit whose answer cycle falls among four answers of one walk
       is answered in t+3)
   * - L2R-6
     - Every invalidation made every lookup in its three cycles stale, so a
       loop of Svinval probes every two or three cycles kept every L1 miss of
       every context from being answered.
     - major
     - Only a bump or an invalidation that covers the lookup's captured
       context makes it stale.
     - top: l2_lookup_across_fence; l2tlb: lookup_stale_by_cycle (covering
       and other fences in each cycle)
   * - L2R-7
     - The epoch capture was described as coming from the L1's response
       register, which an answer-cycle response does not pass.
     - minor
     - The design notes say that the capture comes from whatever gives the
       response, and why a missed request's answer needs no correction.
     - top: l2_lookup_across_bump; the epoch checker
   * - L2R-8
     - If a channel register could block a fill in a hold cycle, a fill
       that waited for that request would hold the lookups for ever.
     - minor
     - No channel register blocks a fill in a hold cycle, and the sweep
       takes the free ports ahead of a fill.
     - l2tlb: fill_beside_lone_lookups, refused_slots_leave_ports_to_fills
   * - L2R-9
     - The interface answered requests waiting on one page one a cycle,
       while the design answers a load and a store waiting on one lookup in
       the same cycle.
     - minor
     - The interface now says one a cycle per port.
     - stress: l2_1_same_page_misses_in_hit_stream
   * - OWR-1
     - A check reads a descriptor that points to array X, a bump marks it,
       the monitor reuses X for a region whose pages were free once DONE
       reads 1, and the check's word read finds an entry that gives the page
       to the requester, naming no bumped enclave, so the check stands.
     - critical
     - A check marked after it read a table descriptor and before it had its
       word of page entries is discarded whatever the entry names. The
       specification says when software may reuse an array page.
     - system: array_page_reused_after_reclaim (the word read waits at a
       stalled read port across the shootdown and the reuse, and the load is
       denied); ``make formal``: pgo_own (word_after_descriptor)
   * - OWR-2
     - A table read whose data returns in the broadcast cycle fills the
       cache after the flush, and a later check of the reclaimed page hits
       the old word.
     - critical
     - Such a read counts as marked and fills nothing, and a flush wins over
       a fill in the same cycle, in the specification and in the cache.
     - ``make formal``: pgo_own; the ownership checker's fill assertion in
       every bench
   * - OWR-3
     - Eight checked results each wait for an L2 fill whose RAM ports are
       taken by lookups, so a bump with no check sent again waits longer
       than 32 cycles and DONE comes later than 48 cycles after the write.
     - target missed
     - No change to the bound. The miss queue forwards a walk result to its
       L1 slots from a register in the cycle after the completion, whether
       or not its fill has found a port, and a fill still waiting when a bump
       takes effect is dropped (R3-1), so no answer waits for a fill. The
       specification now derives the 32 cycles from the completion slots'
       response port and the L1 ports' answers.
     - the top checker's assertion that a bump with no check sent again in
       progress takes effect within 32 cycles of the hold, in every bench of
       the whole block; progress: shootdown_targets_with_walks
   * - OWR-4
     - The worked example of L2-5 gives the walk of enclave 5 an answer after
       a bump of enclave 5, although that walk is stale.
     - minor
     - The example now uses a walk of enclave 7 on a page that enclave 5
       shares, and says what enclave 5's own walk does.
     - reading
   * - OWR-5
     - A check of a walk that the bump made stale is sent again for nothing,
       and the next bump waits for it.
     - minor
     - Such a check is dropped with an answer that the stale walk ignores,
       and the walk restarts from the root.
     - ptw: requester_bump_restarts_walk; the ownership checker's assertion
       that a dropped check belongs to a bumped enclave requester
   * - OWR-6
     - The epoch pipeline model never lets a check end in the checker's
       pipeline during a wait, has every check name the enclave, and its
       variant without the wait for a check sent again fails on another
       rule.
     - minor
     - The model has the checker's pipeline, walks of the enclave and of
       another requester, entries that name the enclave or another owner, and
       the variant fails on an answered check sent again. The protocol
       models page lists what the model leaves out.
     - ``make model``: epoch_pipeline and its variant rows
   * - OWR-7
     - The text on two bumps within one check, the read latency and the
       bound for five to eight checks sent again was loose.
     - minor
     - The specification says that either bump can discard the check, counts
       cycles with ARREADY low in the latency, and tightens the bound for
       five to eight checks.
     - reading
   * - RT-1
     - With ready taken from registers alone, a channel register granted in
       a cycle cannot take that cycle's miss. A port missing on three pages
       in consecutive cycles refills the third in t+7.
     - target missed
     - Each channel holds two requests and is ready while it holds fewer
       than two, so a port missing in consecutive cycles loses no cycle.
     - l2tlb: two_request_channels, consecutive_misses_queue_full;
       top: l2_hit_target (consecutive misses of one port)
   * - RT-2
     - Three misses of one cycle whose lookups need five or six probes
       cannot all start by t+2, and the plan's exception named the wrong
       condition (the size of the entry hit, not the 64 KiB flag of the
       set).
     - target missed
     - The target holds for every other case. The five-or-six-probe case is
       measured and stands on the known-issues list with its figure.
     - l2tlb: three_lanes_probe_counts; top: l2_hit_target
       (five_probes, six_probes TARGET lines)
   * - RT-3
     - An L2 hit of enclave 5 waits two cycles for the load port's response
       register while a local shootdown of enclave 5 takes effect and
       finds the previous counter at zero, and the answer then reaches the
       core with the old epoch after DONE.
     - critical
     - The tag is the epoch current when the response register is loaded,
       and an answer waiting for the register is made stale by a bump and
       looked up again. A previous counter rises only in its bump cycle or
       by the count of a translation loaded then, which an assertion checks.
     - top: rt3_waiting_answer_across_shootdown; the epoch checker's
       previous-counter assertion in every bench of the whole block
   * - RT-4
     - With the tag read from the epoch unit and the count sent back in the
       same cycle, the bump chain ran from the L2 through an L1 into the
       epoch unit and back, across more than two units.
     - timing
     - Each L1 keeps a copy of the 64 epochs, written from the registered
       bump broadcast, and the epoch unit counts each translation from the
       response register a cycle later, treating a loaded but uncounted
       translation as outstanding.
     - top: rt4_shootdown_waits_for_loaded_translation; the top checker's
       assertion that each L1's epoch copy equals the epoch unit's;
       ``make synth``
   * - RT-5
     - A bump in a lookup's address cycle clears superpage entry k after its
       match was registered, and the compare cycle would pick k.
     - minor
     - A bump or covering invalidation in any of the three cycles makes the
       lookup stale, with the mark registered along the lane.
     - l2tlb: stale_marks_every_cycle; top: l2_lookup_across_bump,
       l2_lookup_across_fence (SRAM and superpage hits)
   * - RS-1
     - A host walk's SRAM fill of a page whose owner is enclave 5 waits in
       the miss queue behind another fill. A shootdown of enclave 5 only
       stops the pick in its bump cycle, DONE comes, and the fill is written
       later with owner 5, so a host load hits it after DONE.
     - critical
     - Every bump and every taken invalidation drops every SRAM and
       superpage fill not yet written, queued or picked.
     - l2tlb: waiting_fill_dropped, superpage_fill_events
   * - RS-2
     - A superpage fill of P that replaces Q is dropped by an invalidation
       in its write cycle, but the write marker still stands, so a lookup of
       P compared in the next cycle picks the entry, which still holds Q.
     - critical
     - The marker is registered only for a write that takes place.
     - l2tlb: superpage_fill_events; the L2 checker's assertion that every
       superpage pick equals a search of the array
   * - RS-3
     - The signal table still said that the L1 drops ready in the compare
       cycle, so a hit accepted in the answer cycle would meet the L2 hit's
       answer in the response register.
     - minor
     - The table says that the L1 loads its ready register low in the
       compare and announcement cycles, so ready is low in the answer and
       delivery cycles.
     - reading; the L1 checker's one-response-per-cycle assertion
   * - RS-4
     - Misses of consecutive cycles that need more probes than the two
       ports give in their window (four probes in t and three in t+1), and
       a fill hold in the window, refill one or two cycles late.
     - target missed
     - A hold cycle keeps only one port for the fill or sweep and leaves
       the other to lookups. The cases beyond the ports' capacity are
       stated with their figures and stand on the known-issues list.
     - l2tlb: three_ports_consecutive_cycles, three_ports_beside_fill_hold,
       hold_in_probe_window, hold_in_probe_window_target (a fill's or a
       sweep's hold in t+1 or t+2 of misses needing four to six probes);
       top: l2_hit_target (seven_probes_two_cycles and
       nine_lookups_three_cycles TARGET lines)
   * - RS-5
     - A fill and a sweep step that have both waited four cycles give two
       hold cycles in a row, so a channel's oldest request waits past the
       stated grant bound and a woken slot past its wake bound.
     - major
     - One hold counter for the fill and the sweep, which restarts after
       each hold and counts only cycles in which background work could have
       used a port, so holds are at least five cycles apart.
     - l2tlb: grant_bounds_during_sweep; the L2 bench's grant-bound check
       and the L2 checker's wake bound in every bench
   * - RS-6
     - The answer cycle's status ran from the lane register in the rest of
       the L2 through the miss queue's merge compare and back, with logic on
       both sides of a layout cut.
     - timing
     - The answer stage (lane copies, stale check, status and the miss
       queue) is one module and one layout part, so the status is decided
       from that part's own registers.
     - ``make pnr-pgo_l2tlb``
   * - RS-7
     - The two documents gave opposite orders for two L2 hits of one port
       with the same answer cycle.
     - minor
     - The older goes first and the younger in the next cycle, ahead of held
       answers and walk results.
     - reading
   * - RS-8
     - Wording left from the old pipeline (a load accepted in the answer
       cycle, "channel register").
     - minor
     - Reworded.
     - reading
   * - LC-1
     - Valid bits copied into the RAM row survive a one-cycle clear. A bump
       of enclave 5 clears the flop valid bit of set 17, way 2, but the row
       copy stays 1, and a lookup after DONE hits the old translation. The
       RAM is never reset either.
     - critical
     - Valid bits live only in the flops. Each port reads its set's four
       bits in the address cycle and registers them, with a flush or a sweep
       clear of that cycle applied. Only the enclaves, which a fill alone
       writes, are copied into the row.
     - l2tlb: clear_in_lookup_cycles, lookup_first_cycle_after_reset;
       top: lc1_clear_in_lookup_cycles
   * - LC-2
     - A superpage fill overwrites the picked entry before it is read out.
       A lookup of S1 registers its pick of entry 7 in its address cycle,
       a fill of another enclave's page S2 writes entry 7 at the end of
       that cycle, and the compare cycle reads S2 out.
     - critical
     - An entry written at the end of the address cycle takes the fill's
       own compare in every registered pick, so the old entry is never
       picked.
     - l2tlb: super_fill_victim_in_lookup; top: lc2_super_fill_victim
   * - LC-3
     - A fill write forwarded into the registered copy joins new flop fields
       to the old RAM word, so a lookup hits old page Q with the new
       owner 5 instead of 7.
     - critical
     - The grant never lets a fill write a set that a lookup reads in the
       same cycle. The row holds the enclaves, and a way written in the
       cycle before the address cycle reads as invalid in the copy. Only
       clears are forwarded.
     - l2tlb: fill_and_lookup_same_set; top: lc3_fill_lookup_same_set
   * - LC-4
     - The cut rule let both sides of a cut spend the leftover, since it
       said the two delays add up to no more than a period less the
       uncertainty.
     - wording
     - The two sides come from one split time and add up to exactly one
       period less the cut's uncertainty.
     - ``make pnr`` (the report lists every cut's two delays and fails where
       they do not add up)
   * - LC-5
     - An assumed clock insertion delay can hide a violation, when the part
       is laid out again with a longer tree or a slow-corner value is used
       at the fast corner.
     - major
     - The cut ports are timed against the insertion delay of the layout
       being signed off, at each corner and for setup and hold, with a
       margin and a bound on the skew between the parts' trees added to the
       cut's uncertainty.
     - ``make pnr`` (the report prints each part's measured insertion delay
       at both corners beside the one its constraints used)
   * - UC-1
     - The load request reaches the data TLB at 2.5 ns on the ideal clock,
       passes the compare and leaves on the offer cut, due 8.0 ns after the
       TLB's own reference, so the TLB signs off up to its insertion delay
       more than the assembled block gives.
     - major
     - Every port of a unit or part laid out alone, the block's own ports
       included, counts from that unit's reference register, with the
       budgets unchanged.
     - ``make pnr-report`` (lists every port's reference in
       ``build/pnr/ports.txt`` and fails on a port timed on another origin)
   * - UC-2
     - With a reference pin the shares on both sides come from one measured
       arrival, so the insertion check could not fail, and a reference named
       first can sit at either end of a tree 0.7 to 2.0 ns deep.
     - major
     - The reference is the flop nearest the middle of the flops at the
       unit's ports, taken again after the tree and on the global routes.
       The skew bound goes into every cut's uncertainty for setup and hold,
       and the report lists each unit's reference arrival at both corners
       and their spread. No assembled layout is run, so the balance of the
       references stays an assumption.
     - ``make pnr-report`` (prints the references and the spread and fails
       where a unit's reference is missing at either corner)
   * - UC-3
     - The ports between the walkers' three layout pieces had only the
       global minimum delays, so no layout timed a walker's lookup through
       the walk caches, and a cut with no delays was never paired.
     - major
     - Those ports have budgets of their own, and the report fails on any
       port, other than the clock, that lacks a maximum or a minimum delay.
       The walkers' unit is still laid out in pieces (UC-5).
     - ``make pnr-report``, also run once on a copy of the register block's
       sign-off constraints with the maximum delay of ``regs_own_flush_o``
       removed, where it failed on that port
   * - UC-4
     - A cut's two shares add up to one period less the uncertainty, so the
       route between two units, millimetres across the SRAM side and longer
       for the bump broadcast, is timed by no one.
     - major
     - Not built yet. The cuts between units still give the net no share
       of its own, and the known-issues list says so.
     - none yet
   * - UC-5
     - The data TLB is laid out with 8 entries, so its full-size tree, the
       hold of a slot register that leaves before its reference and the
       48-entry compare into the offer are never laid out.
     - major
     - Not built yet. The L1s, the ownership checker and the walkers' unit
       are still laid out at the layout sizes, the walkers' unit also in
       pieces, and the offer still carries its fields after the L1's
       compare. The known-issues list says so.
     - none yet
   * - LCR-1
     - Tests of the L2 bench that passed on the three-step superpage fill
       and the old SRAM fill visibility address their lookups at fixed
       cycles after a walk's completion (same_page_in_fill_cycle,
       victim_page_in_fill_cycle, the fill calibration and cycle table,
       flag_window_64k_miss and flag_stale_64k), and would fail on the new
       timing.
     - major
     - The bench's fill constants follow the new steps (superpage write in
       c+4, SRAM way readable from w+2), and each of those tests keeps its
       checks on the cycle that the design notes now give.
     - l2tlb: the tests named, with super_fill_steps and
       sram_fill_visibility
   * - LCR-2
     - The last compare cycle of an address probe ends the probe's mask. A
       lookup of the same ASID and set, held back by the probe and addressed
       in that cycle, compares after the mask has ended, so only the sweep
       clear in the valid copy makes it miss, and no test named it.
     - major
     - The clear in the copy is kept, and the test covers the case.
     - l2tlb: clear_in_lookup_cycles (the probe's last compare cycle)
   * - LCR-3
     - The documents gave three readings of a flush in a lookup's cycles:
       miss in the address cycle only, never a hit, and no effect on a
       context it does not cover.
     - major
     - A flush is an invalidation. A lookup whose context it covers is
       stale in every cycle and never hits the cleared entry. A flush of
       other contexts can leave the lookup a hit or a miss.
     - l2tlb: clear_in_lookup_cycles (covering flushes only)
   * - LCR-4
     - A clear in the cycle after an SRAM write, when the valid flops take
       the write, was specified for a bump only, so a flush there could
       leave the written way valid after the fence is done.
     - minor
     - Every clear of that cycle applies to the way being written.
     - l2tlb: fill_and_lookup_same_set, clear_in_lookup_cycles
   * - LCR-5
     - The design notes justified the forced miss of a way written in the
       cycle before the address cycle by flop fields that now live in the
       row.
     - minor
     - The reason given is the timing rules' own, that the copy takes
       clears only. The lookup walks again.
     - l2tlb: sram_fill_visibility
   * - LCR-6
     - The Clock section still said the two sides of a cut add up to the
       period, and gave no rule for the parts' own clock trees, no margin,
       no skew bound and no slew, capacitance or fanout check.
     - major
     - The Clock section gives the cut rule with its margin and skew bound
       and the checks of the layout report.
     - ``make pnr``
   * - LCR-7
     - A lookup cannot be addressed in the first cycle after reset, since
       the channels are empty then.
     - wording
     - The earliest lookup after reset is addressed in the second cycle.
     - l2tlb: lookup_first_cycle_after_reset
   * - LCR-8
     - The sweep row of the SRAM table said the fence's own lookups are
       stale in the answer cycle, which holds only for a lookup in flight
       when the command is taken.
     - wording
     - The row says that the compare cycle masks the entries that the
       running sweep covers.
     - reading
   * - LCR-9
     - The 64 KiB flag's example granted its lookup in the cycle after the
       write, which now misses whatever the flag.
     - wording
     - The example grants it a cycle later.
     - reading
   * - LCR-10
     - The masks of the valid copy, if applied after the port select, would
       follow the grant, whose path to the macro pins is already the
       longest before repair.
     - minor
     - The flush, sweep and written-way masks are applied to each source
       before the select, so only the select follows the grant.
     - ``make synth``, ``make pnr-pgo_l2_sram``
   * - LO-1
     - A supervisor load of page P fails its L2 hit and walks, and a younger
       user load of P that passes the same hit waits for that walk. The
       L2-hit target still said the answer is late by at most one older L2
       hit of the port, and the bump rules still said a bump waits for
       every checked walk result to be loaded, although it now drops one
       held behind an older request of its page.
     - minor
     - Those sentences of the interface specification and the design notes
       name the held result once, where they state the rule.
     - reading
   * - OF-1
     - Region R's table descriptor is cached and points to array X, where
       page p is free. The monitor points R at array Y, which differs from X
       only in giving p to enclave 7, and needs no bump for that. A check of
       p for enclave 7 takes R's descriptor from the cache, reads X's word
       itself and denies p, although the table gave p to enclave 7 at every
       cycle since the check started.
     - critical
     - A free entry is used only when its word and the table descriptor that
       led to it were both read after the check was accepted. Otherwise the
       check goes back once and reads both again, taking no descriptor from
       the cache and merging only onto reads that followed its start. A check
       sent again does the same from its launch, so it still makes at most
       two reads.
     - ``make formal`` (free_entry_fresh), the ownership checker's
       nameless_answer_fresh
