// Invariants of a first-level TLB: unique entries, one response per port and cycle, every
// request answered exactly once, misses of one page answered in order, ready low whenever a slot
// loads the response register, refused misses woken in order and answered within the bound, and
// lookups and fill probes that agree with the package's match and permission rules

module pgo_l1_checker
  import pgo_pkg::*;
#(
    parameter  int unsigned ENTRIES  = 32,
    parameter  int unsigned SLOTS    = 4,
    parameter  int unsigned PORTS    = 1,
    parameter  int unsigned CHANNELS = 1,
    parameter  bit          IS_DTLB  = 1'b0,
    localparam int unsigned PORT_W   = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned PROBES   = CHANNELS + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [   PORTS-1:0]              tlb_core_ready_o,
    input logic        [   PORTS-1:0]              tlb_core_resp_valid_o,
    input xlate_resp_t [   PORTS-1:0]              tlb_core_resp_o,
    input logic        [   PORTS-1:0]              hit_accept,
    input xlate_req_t  [   PORTS-1:0]              core_tlb_req_i,
    input logic        [   PORTS-1:0]              tlb_fault_log_valid_o,
    input logic        [ENCLAVES-1:0][EPOCH_W-1:0] epoch_copy_q,

    input logic            [CHANNELS-1:0] tlb_l2_req_valid_o,
    input l2_req_t         [CHANNELS-1:0] tlb_l2_req_o,
    input logic            [         1:0] l2_tlb_compare_valid_i,
    input l2_slot_t        [         1:0] l2_tlb_compare_i,
    input logic            [         1:0] l2_tlb_lookup_valid_i,
    input l2_lookup_resp_t [         1:0] l2_tlb_lookup_resp_i,
    input logic                           l2_tlb_announce_valid_i,
    input l2_slots_t                      l2_tlb_announce_i,
    input logic                           l2_tlb_walk_valid_i,
    input l2_slots_t                      l2_tlb_walk_slots,
    input logic                           l2_tlb_wake_valid_i,
    input l2_slot_t                       l2_tlb_wake_i,
    input logic            [   SLOTS-1:0] walk_slots,
    input logic                           epoch_bump_valid_i,
    input logic                           inval_taken,
    input inval_t                         sdn_inval_i,

    // Array and slot state
    input logic       [ENTRIES-1:0]             entry_valid,
    input tlb_entry_t [ENTRIES-1:0]             entry,
    input logic       [  SLOTS-1:0][       2:0] slot_state,
    input logic       [  SLOTS-1:0][       2:0] slot_state_next,
    input logic       [  SLOTS-1:0]             slot_woken,
    input logic       [  SLOTS-1:0][PORT_W-1:0] slot_port,
    input xlate_req_t [  SLOTS-1:0]             slot_req,
    input xlate_ctx_t [  SLOTS-1:0]             slot_ctx,

    // Lookups and probes
    input logic       [ PORTS-1:0][  VPN_W-1:0] lookup_vpn,
    input xlate_ctx_t [ PORTS-1:0]              lookup_ctx,
    input access_e    [ PORTS-1:0]              lookup_access,
    input logic       [ PORTS-1:0]              lookup_hlvx,
    input logic       [ PORTS-1:0]              lookup_hit,
    input logic       [ PORTS-1:0]              lookup_allowed,
    input tlb_entry_t [ PORTS-1:0]              lookup_entry,
    input logic       [       2:0]              arrive_valid,
    input tlb_entry_t [       2:0]              arrive_entry,
    input logic                                 context_stale,
    input logic       [PROBES-1:0][  VPN_W-1:0] probe_vpn,
    input xlate_ctx_t [PROBES-1:0]              probe_ctx,
    input logic       [PROBES-1:0][ENTRIES-1:0] probe_match,
    input logic                                 pending,

    // Answer path of the slot chosen to answer a new result
    input logic [PORTS-1:0]            answer_valid,
    input logic [PORTS-1:0][SLOTS-1:0] new_select,
    input logic [PORTS-1:0]            new_valid,
    input logic [SLOTS-1:0]            result_final,
    input logic [SLOTS-1:0]            resend
);

  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_SEND = 3'd1;
  localparam logic [2:0] STATE_LOOKUP = 3'd2;
  localparam logic [2:0] STATE_PARKED = 3'd4;
  localparam logic [2:0] STATE_DONE = 3'd6;
  localparam logic [2:0] STATE_ANSWER = 3'd7;

  // Cycles from a wake-up to the answer cycle of the slot's new lookup, and cycles that a
  // lookup spends in its channel register and address cycle
  localparam int unsigned WAKE_LIMIT = 14;
  localparam int unsigned LOOKUP_LIMIT = 8;

  // Identical entries
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j]
            && (entry[i].size == entry[j].size)
            && ((entry[i].vpn & ~size_mask(
                entry[i].size
            )) == (entry[j].vpn & ~size_mask(
                entry[j].size
            ))) && (entry[i].enclave == entry[j].enclave) && (entry[i].virt == entry[j].virt) &&
                (entry[i].s1_bare == entry[j].s1_bare) && (entry[i].g_bare == entry[j].g_bare) &&
                (entry[i].vmid == entry[j].vmid) && (entry[i].asid == entry[j].asid) &&
                (entry[i].is_global == entry[j].is_global)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_unique_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate);

  logic past_valid_q;

  // Lookups against entry_match and entry_check on the whole array
  for (genvar p = 0; p < PORTS; p++) begin : g_lookup
    logic reference_hit;
    always_comb begin
      reference_hit = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        reference_hit = reference_hit ||
            (entry_valid[i] && entry_match(entry[i], lookup_vpn[p], lookup_ctx[p]));
      end
      for (int a = 0; a < 3; a++) begin
        reference_hit = reference_hit ||
            (arrive_valid[a] && entry_match(arrive_entry[a], lookup_vpn[p], lookup_ctx[p]));
      end
    end
    a_lookup_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !context_stale |-> (lookup_hit[p] == reference_hit));
    a_lookup_stale_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) context_stale |-> !lookup_hit[p]);
    a_lookup_allowed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_hit[p] |-> lookup_allowed[p] == (entry_check(
        lookup_entry[p], lookup_access[p], lookup_hlvx[p], lookup_ctx[p]
    ) == WALK_LEAF));
  end

  // Probe registers against a fresh compare with last cycle's probe page
  logic       [PROBES-1:0][VPN_W-1:0] probe_vpn_past;
  xlate_ctx_t [PROBES-1:0]            probe_ctx_past;

  always_ff @(posedge clk_i) begin
    probe_vpn_past <= probe_vpn;
    probe_ctx_past <= probe_ctx;
  end

  for (genvar r = 0; r < PROBES; r++) begin : g_probe
    logic [ENTRIES-1:0] reference_match;
    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        reference_match[i] = entry_valid[i] &&
            entry_match(entry[i], probe_vpn_past[r], probe_ctx_past[r]);
      end
    end
    a_probe_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && ((r < CHANNELS) || pending) |-> (probe_match[r] == reference_match));
  end

  // Sources that load the response register in this cycle, by port: a hit, or a slot that
  // frees with its answer
  logic [PORTS-1:0][           1:0] freed_count;
  logic [PORTS-1:0][CORE_TAG_W-1:0] freed_tag;
  logic [PORTS-1:0]                 one_source_q;
  logic [PORTS-1:0][CORE_TAG_W-1:0] source_tag_q;
  logic [PORTS-1:0]                 slot_free_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      one_source_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        one_source_q[p] <= (hit_accept[p] ? 2'd1 : 2'd0) + freed_count[p] == 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PORTS; p++) begin
      source_tag_q[p] <= hit_accept[p] ? core_tlb_req_i[p].tag : freed_tag[p];
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      freed_count[p]   = '0;
      freed_tag[p]     = '0;
      slot_free_now[p] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if ((slot_state[s] != STATE_FREE) && (slot_state_next[s] == STATE_FREE)
            && (slot_port[s] == PORT_W'(p))) begin
          freed_count[p] = freed_count[p] + 2'd1;
          freed_tag[p]   = slot_req[s].tag;
        end
        slot_free_now[p] = slot_free_now[p] || (slot_state[s] == STATE_FREE);
      end
    end
  end

  logic [ENCLAVES-1:0][EPOCH_W-1:0] copy_last_q;

  always_ff @(posedge clk_i) begin
    copy_last_q <= epoch_copy_q;
  end

  // A response comes from exactly one source loaded in the last cycle, a hit or one slot that
  // freed, and a slot frees only with its answer, so nothing is answered twice or lost
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> (tlb_core_resp_valid_o[p] == one_source_q[p]));
    a_no_double :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hit_accept[p] ? 2'd1 : 2'd0) + freed_count[p] <= 2'd1);
    a_source_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_core_resp_valid_o[p] |-> (tlb_core_resp_o[p].tag == source_tag_q[p]));
    a_hit_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_accept[p] |=> tlb_core_resp_valid_o[p] && (tlb_core_resp_o[p].tag == $past(
        core_tlb_req_i[p].tag
    )));

    // Ready comes from a register that is low in every cycle in which a slot loads the
    // response register, so no hit can meet a slot answer
    a_ready_low_for_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (freed_count[p] != 2'd0) || answer_valid[p] |-> !tlb_core_ready_o[p]);
    a_ready_with_free_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_core_ready_o[p] |-> slot_free_now[p]);

    a_new_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_valid[p] == (|(new_select[p] & result_final & ~resend)));
    // The tag is the epoch of its enclave in the load cycle, from the TLB's copy
    a_tag_from_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && tlb_core_resp_valid_o[p]
      |-> (tlb_core_resp_o[p].epoch_tag.epoch == copy_last_q[tlb_core_resp_o[p].epoch_tag.enclave]));

    a_log_with_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_fault_log_valid_o[p] |-> tlb_core_resp_valid_o[p] && tlb_core_resp_o[p].fault);
  end

  // Misses of one port, page and context are answered in the order in which they were taken,
  // one a cycle. The checker keeps its own order of the slots, from their state, and a slot
  // that frees with its answer must find every slot of its port, page and context that was
  // taken before it already free.
  logic [SLOTS-1:0][SLOTS-1:0] taken_before_q;
  logic [SLOTS-1:0]            slot_taken_now;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_taken_now[s] = (slot_state[s] == STATE_FREE) && (slot_state_next[s] != STATE_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_before_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (slot_taken_now[s]) begin
            taken_before_q[j][s] <= slot_state[j] != STATE_FREE;
          end else if (slot_taken_now[j]) begin
            taken_before_q[j][s] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_order
    logic freed;
    logic older_waiting;

    always_comb begin
      freed = (slot_state[s] != STATE_FREE) && (slot_state_next[s] == STATE_FREE);
      older_waiting = 1'b0;
      for (int j = 0; j < SLOTS; j++) begin
        logic same_page;
        same_page = (slot_port[j] == slot_port[s]) && same_context(slot_ctx[j], slot_ctx[s]) &&
            (slot_req[j].vaddr[VA_W-1:OFFSET_W] == slot_req[s].vaddr[VA_W-1:OFFSET_W]);
        if ((j != s) && taken_before_q[j][s] && (slot_state[j] != STATE_FREE) && same_page) begin
          older_waiting = 1'b1;
        end
      end
    end

    a_answer_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) freed |-> !older_waiting);
  end

  // Ready is low in reset
  a_ready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> (tlb_core_ready_o == '0));

  // L2 offers
  for (genvar k = 0; k < CHANNELS; k++) begin : g_channel
    a_request_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_l2_req_valid_o[k] |-> (tlb_l2_req_o[k].dtlb == IS_DTLB)
                               && (tlb_l2_req_o[k].slot < L1_SLOT_W'(SLOTS)));
  end

  // A bump waits until every walk result has been answered, so none meets one in the slots
  a_no_walk_result_at_bump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i |-> !(l2_tlb_walk_valid_i && (|walk_slots)));

  // A walk result reaches the slots announced in the cycle before
  a_walk_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_tlb_walk_valid_i |-> past_valid_q && $past(
      l2_tlb_announce_valid_i
  ) && ($past(
      l2_tlb_announce_i
  ) == l2_tlb_walk_slots));

  // A walk result reaching a walking slot is sent back to the L2 exactly when a bump or an
  // invalidation covering the slot's context is taken in that cycle or in its announcement
  // cycle
  for (genvar s = 0; s < SLOTS; s++) begin : g_walk_stale
    logic walk_here;
    logic covered;
    logic covered_q;
    assign walk_here = l2_tlb_walk_valid_i && walk_slots[s];
    assign covered = epoch_bump_valid_i || (inval_taken && inval_covers_ctx(
        slot_ctx[s], sdn_inval_i
    ));

    // The cycle's outcome is registered here, so that both simulators judge the next state alike
    logic sent_back_q;
    logic kept_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        covered_q   <= 1'b0;
        sent_back_q <= 1'b0;
        kept_q      <= 1'b0;
      end else begin
        covered_q   <= covered;
        sent_back_q <= walk_here && (covered || covered_q);
        kept_q      <= walk_here && !(covered || covered_q);
      end
    end

    a_walk_result_stale :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_back_q |-> (slot_state[s] == STATE_SEND));
    a_walk_result_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_q |-> (slot_state[s] == STATE_FREE) || (slot_state[s] == STATE_DONE));
  end

  // Lookups in their compare and answer cycles reach only slots that wait for them, and every
  // slot in its answer cycle gets its answer. The instruction TLB has one channel, so at most
  // one of its lookups is in each stage.
  logic [1:0] compare_mine;
  logic [1:0] lane_mine;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      compare_mine[k] = l2_tlb_compare_valid_i[k] && (l2_tlb_compare_i[k].dtlb == IS_DTLB);
      lane_mine[k] = l2_tlb_lookup_valid_i[k] && (l2_tlb_lookup_resp_i[k].dtlb == IS_DTLB);
    end
  end

  if (CHANNELS == 1) begin : g_one_lane
    a_one_compare :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(&compare_mine));
    a_one_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(&lane_mine));
  end

  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_compare_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_mine[k] |-> (l2_tlb_compare_i[k].slot < L1_SLOT_W'(SLOTS))
                          && (slot_state[l2_tlb_compare_i[k].slot[$clog2(
        SLOTS
    )-1:0]] == STATE_LOOKUP));
    a_lane_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_mine[k] |-> (l2_tlb_lookup_resp_i[k].slot < L1_SLOT_W'(SLOTS))
                       && (slot_state[l2_tlb_lookup_resp_i[k].slot[$clog2(
        SLOTS
    )-1:0]] == STATE_ANSWER));
    a_no_hit_when_stale :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_mine[k] && (epoch_bump_valid_i || (inval_taken && inval_covers_ctx(
        slot_ctx[l2_tlb_lookup_resp_i[k].slot[$clog2(SLOTS)-1:0]], sdn_inval_i
    ))) |-> (l2_tlb_lookup_resp_i[k].status != L2_HIT));
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic answered_here;
    always_comb begin
      answered_here = 1'b0;
      for (int k = 0; k < 2; k++) begin
        answered_here = answered_here
                     || (lane_mine[k] && (l2_tlb_lookup_resp_i[k].slot == L1_SLOT_W'(s)));
      end
    end
    a_lookup_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_state[s] == STATE_ANSWER) |-> answered_here);

    // A lookup taken into a channel register is not lost: the L2 grants the register within
    // four cycles of loading it and compares the lookup in the next cycle
    logic [3:0] lookup_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_age_q <= '0;
      end else if (slot_state[s] != STATE_LOOKUP) begin
        lookup_age_q <= '0;
      end else if (lookup_age_q != '1) begin
        lookup_age_q <= lookup_age_q + 4'd1;
      end
    end

    a_lookup_compared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_state[s] == STATE_LOOKUP) |-> (lookup_age_q < 4'(LOOKUP_LIMIT)));
  end

  // Refused misses. The checker keeps the number of refused misses of both TLBs that still
  // wait, from the lanes and the wake-ups that every L1 sees. A slot refused with R misses
  // ahead of it is woken before more than R other slots are woken, and the answer cycle of its
  // new lookup comes within WAKE_LIMIT cycles of its wake-up.
  localparam int unsigned LIST_W = $clog2(L1_SLOTS + 1);

  logic [LIST_W-1:0] waiting_q;
  logic [       1:0] refused_now;
  logic              wake_here;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      refused_now[k] = l2_tlb_lookup_valid_i[k] && (l2_tlb_lookup_resp_i[k].status == L2_REFUSED);
    end
    wake_here = l2_tlb_wake_valid_i && (l2_tlb_wake_i.dtlb == IS_DTLB);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + LIST_W'(refused_now[0]) + LIST_W'(refused_now[1])
          - LIST_W'(l2_tlb_wake_valid_i);
    end
  end

  a_waiting_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_q <= LIST_W'(ITLB_SLOTS + DTLB_SLOTS));

  // Slot numbers past this build's own slots
  // The ports carry the full slot space, so a data TLB with fewer slots must
  // never be named by a wake-up, a walk result or an announcement beyond them.
  a_wake_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wake_here |-> (l2_tlb_wake_i.slot < L1_SLOT_W'(SLOTS)));

  if (IS_DTLB && (SLOTS < PORT_DTLB_SLOTS)) begin : g_upper_slots
    a_walk_upper :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_tlb_walk_valid_i |-> (l2_tlb_walk_slots.dtlb_slots[PORT_DTLB_SLOTS-1:SLOTS] == '0));
    a_announce_upper :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_tlb_announce_valid_i |-> (l2_tlb_announce_i.dtlb_slots[PORT_DTLB_SLOTS-1:SLOTS] == '0));
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_refused
    logic              refused_here;
    logic              refused_lane_one;
    logic              woken_here;
    logic [LIST_W-1:0] ahead_q;
    logic [LIST_W-1:0] passed_q;
    logic              wake_wait_q;
    logic [       3:0] wake_age_q;

    always_comb begin
      refused_here     = 1'b0;
      refused_lane_one = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (lane_mine[k] && refused_now[k] && (l2_tlb_lookup_resp_i[k].slot == L1_SLOT_W'(s))) begin
          refused_here     = 1'b1;
          refused_lane_one = k == 1;
        end
      end
      woken_here = wake_here && (l2_tlb_wake_i.slot == L1_SLOT_W'(s));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ahead_q     <= '0;
        passed_q    <= '0;
        wake_wait_q <= 1'b0;
        wake_age_q  <= '0;
      end else begin
        if (refused_here) begin
          ahead_q  <= waiting_q - LIST_W'(l2_tlb_wake_valid_i)
              + LIST_W'(refused_lane_one && refused_now[0]);
          passed_q <= '0;
        end else if ((slot_state[s] == STATE_PARKED) && l2_tlb_wake_valid_i && !woken_here) begin
          passed_q <= passed_q + LIST_W'(1);
        end
        if (woken_here) begin
          wake_wait_q <= 1'b1;
          wake_age_q  <= '0;
        end else if ((slot_state[s] == STATE_ANSWER) || (slot_state[s] == STATE_FREE)) begin
          wake_wait_q <= 1'b0;
        end else if (wake_wait_q) begin
          wake_age_q <= wake_age_q + 4'd1;
        end
      end
    end

    a_woken_parked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      woken_here |-> (slot_state[s] == STATE_PARKED));
    a_woken_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_state[s] == STATE_PARKED) |-> (passed_q <= ahead_q));
    // Two woken slots of one channel go one after the other
    logic offered;
    logic crowded;
    always_comb begin
      offered = 1'b0;
      crowded = 1'b1;
      for (int k = 0; k < CHANNELS; k++) begin
        offered = offered || (tlb_l2_req_valid_o[k] && (tlb_l2_req_o[k].slot == L1_SLOT_W'(s)));
        crowded = crowded && tlb_l2_req_valid_o[k] &&
            (slot_woken[tlb_l2_req_o[k].slot[$clog2(SLOTS)-1:0]] ||
             (wake_here && (l2_tlb_wake_i.slot == tlb_l2_req_o[k].slot)));
      end
    end

    a_woken_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      woken_here && !offered |=> offered || crowded);
    a_woken_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_wait_q |-> (wake_age_q < 4'(WAKE_LIMIT)));
  end

endmodule

bind pgo_l1_tlb pgo_l1_checker #(
    .ENTRIES (ENTRIES),
    .SLOTS   (SLOTS),
    .PORTS   (PORTS),
    .CHANNELS(CHANNELS),
    .IS_DTLB (IS_DTLB)
) u_l1_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .tlb_core_ready_o       (tlb_core_ready_o),
    .tlb_core_resp_valid_o  (tlb_core_resp_valid_o),
    .tlb_core_resp_o        (tlb_core_resp_o),
    .hit_accept             (hit_accept),
    .core_tlb_req_i         (core_tlb_req_i),
    .tlb_fault_log_valid_o  (tlb_fault_log_valid_o),
    .epoch_copy_q           (epoch_copy_q),
    .tlb_l2_req_valid_o     (tlb_l2_req_valid_o),
    .tlb_l2_req_o           (tlb_l2_req_o),
    .l2_tlb_compare_valid_i (l2_tlb_compare_valid_i),
    .l2_tlb_compare_i       (l2_tlb_compare_i),
    .l2_tlb_lookup_valid_i  (l2_tlb_lookup_valid_i),
    .l2_tlb_lookup_resp_i   (l2_tlb_lookup_resp_i),
    .l2_tlb_announce_valid_i(l2_tlb_announce_valid_i),
    .l2_tlb_announce_i      (l2_tlb_announce_i),
    .l2_tlb_walk_valid_i    (l2_tlb_walk_valid_i),
    .l2_tlb_walk_slots      ({l2_tlb_walk_resp_i.itlb_slots, l2_tlb_walk_resp_i.dtlb_slots}),
    .l2_tlb_wake_valid_i    (l2_tlb_wake_valid_i),
    .l2_tlb_wake_i          (l2_tlb_wake_i),
    .walk_slots             (u_miss.walk_slots),
    .epoch_bump_valid_i     (epoch_bump_valid_i),
    .inval_taken            (inval_taken),
    .sdn_inval_i            (sdn_inval_i),
    .entry_valid            (u_array.valid_q),
    .entry                  (u_array.entry_q),
    .slot_state             (u_miss.u_slots.state_q),
    .slot_state_next        (u_miss.u_slots.state_d),
    .slot_woken             (u_miss.u_slots.woken_q),
    .slot_port              (u_miss.u_slots.port_q),
    .slot_req               (u_miss.u_slots.req_q),
    .slot_ctx               (u_miss.u_slots.ctx_q),
    .lookup_vpn             (lookup_vpn),
    .lookup_ctx             (lookup_ctx),
    .lookup_access          (lookup_access),
    .lookup_hlvx            (lookup_hlvx),
    .lookup_hit             (lookup_hit),
    .lookup_allowed         (lookup_allowed),
    .lookup_entry           (lookup_entry),
    .arrive_valid           (arrive_valid),
    .arrive_entry           (arrive_entry),
    .context_stale          (u_array.context_stale),
    .probe_vpn              (probe_vpn),
    .probe_ctx              (probe_ctx),
    .probe_match            (u_array.probe_q),
    .pending                (u_miss.u_fill.pending_q),
    .answer_valid           (answer_valid),
    .new_select             (u_miss.u_slots.u_answer.new_select),
    .new_valid              (u_miss.u_slots.u_answer.new_valid),
    .result_final           (u_miss.u_slots.result_final),
    .resend                 (u_miss.u_slots.resend_d)
);
