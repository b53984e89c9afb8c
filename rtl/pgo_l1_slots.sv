// Miss slots of a first-level TLB
//
// A slot holds one missed request with the context captured at its acceptance, offers it to
// the L2 and turns the L2 outcome or walk result into the response for its own access. A
// request whose page and context equal a waiting slot's follows that slot and takes its result.
// The L2 shows a lookup in its compare cycle, so the slot knows a cycle ahead that its answer
// cycle comes, and the port's ready register is loaded low for the answer cycle. A refused
// slot waits for its wake-up.

module pgo_l1_slots
  import pgo_pkg::*;
#(
    parameter  int unsigned SLOTS    = 4,
    parameter  int unsigned PORTS    = 1,
    parameter  int unsigned CHANNELS = 1,
    parameter  bit          IS_DTLB  = 1'b0,
    localparam int unsigned SLOT_W   = $clog2(SLOTS),
    localparam int unsigned PORT_W   = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation from the lookup stage
    input logic       [PORTS-1:0] alloc_valid_i,
    input xlate_req_t [PORTS-1:0] alloc_req_i,
    input xlate_ctx_t [PORTS-1:0] alloc_ctx_i,
    input logic       [PORTS-1:0] alloc_force_walk_i,
    input logic       [PORTS-1:0] alloc_out_of_range_i,

    // Ready terms of the next cycle
    output logic [PORTS-1:0] port_free_next_o,
    output logic [PORTS-1:0] port_due_next_o,

    // Answers of missed requests, without the epoch
    output logic        [PORTS-1:0]                answer_valid_o,
    output xlate_resp_t [PORTS-1:0]                answer_o,
    output logic        [PORTS-1:0][ENCLAVE_W-1:0] answer_enclave_o,
    output logic        [PORTS-1:0][  EPOCH_W-1:0] answer_epoch_o,
    output logic        [PORTS-1:0]                answer_log_valid_o,
    output log_record_t [PORTS-1:0]                answer_log_o,

    // L2 offers, lookups in flight, answers, walk results and wake-ups
    output logic            [CHANNELS-1:0] l2_req_valid_o,
    input  logic            [CHANNELS-1:0] l2_req_ready_i,
    output l2_req_t         [CHANNELS-1:0] l2_req_o,
    input  logic            [         1:0] l2_compare_valid_i,
    input  l2_slot_t        [         1:0] l2_compare_i,
    input  logic            [         1:0] l2_lookup_valid_i,
    input  l2_lookup_resp_t [         1:0] l2_lookup_resp_i,
    input  logic                           l2_announce_valid_i,
    input  l2_slots_t                      l2_announce_i,
    input  logic                           l2_walk_valid_i,
    input  l2_walk_resp_t                  l2_walk_resp_i,
    input  logic                           l2_wake_valid_i,
    input  l2_slot_t                       l2_wake_i,

    // Epoch copy of the TLB
    input logic [ENCLAVES-1:0][EPOCH_W-1:0] epoch_copy_i,

    // Bump and taken invalidation in this cycle
    input logic   bump_valid_i,
    input logic   inval_taken_i,
    input inval_t inval_i,

    // Walk results held for the core
    output logic walk_held_o,

    // State for the fill ports
    output logic       [      1:0]             compare_mine_o,
    output logic       [      1:0][SLOT_W-1:0] compare_slot_o,
    output logic       [SLOTS-1:0]             walk_slots_o,
    output logic                               walk_stale_o,
    output logic       [SLOTS-1:0][ VPN_W-1:0] slot_vpn_o,
    output xlate_ctx_t [SLOTS-1:0]             slot_ctx_o
);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_SEND   = 3'd1,
    SLOT_LOOKUP = 3'd2,
    SLOT_WALK   = 3'd3,
    SLOT_PARKED = 3'd4,
    SLOT_FOLLOW = 3'd5,
    SLOT_DONE   = 3'd6,
    SLOT_ANSWER = 3'd7
  } slot_state_e;

  function automatic logic [SLOTS-1:0] lowest(logic [SLOTS-1:0] request);
    return request & (~request + SLOTS'(1'b1));
  endfunction

  function automatic logic [SLOTS-1:0] first_from(logic [SLOTS-1:0] request,
                                                  logic [SLOTS-1:0] upper);
    logic [SLOTS-1:0] request_upper;
    request_upper = request & upper;
    return (request_upper != '0) ? lowest(request_upper) : lowest(request);
  endfunction

  function automatic logic [SLOT_W-1:0] index_of(logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (onehot[s]) begin
        index = index | SLOT_W'(s);
      end
    end
    return index;
  endfunction

  // Two or more bits set
  function automatic logic several(logic [SLOTS-1:0] request);
    return (request & (request - SLOTS'(1'b1))) != '0;
  endfunction

  // Slot state
  slot_state_e  [SLOTS-1:0]             state_q;
  slot_state_e  [SLOTS-1:0]             state_d;
  logic         [SLOTS-1:0][PORT_W-1:0] port_q;
  xlate_req_t   [SLOTS-1:0]             req_q;
  xlate_ctx_t   [SLOTS-1:0]             ctx_q;
  logic         [SLOTS-1:0]             force_walk_q;
  logic         [SLOTS-1:0]             force_walk_d;
  logic         [SLOTS-1:0]             walked_q;
  logic         [SLOTS-1:0]             walked_d;
  logic         [SLOTS-1:0]             woken_q;
  logic         [SLOTS-1:0]             woken_d;
  logic         [SLOTS-1:0]             held_hit_q;
  logic         [SLOTS-1:0]             held_hit_d;
  logic         [SLOTS-1:0]             out_of_range_q;
  logic         [SLOTS-1:0][SLOT_W-1:0] leader_q;
  walk_result_t [SLOTS-1:0]             result_q;
  logic         [SLOTS-1:0][ SLOTS-1:0] older_q;
  logic         [SLOTS-1:0]             stale_q;
  logic                                 turn_q;

  logic         [SLOTS-1:0]             slot_free;
  logic         [SLOTS-1:0]             slot_send;
  logic         [SLOTS-1:0]             slot_done;
  logic         [SLOTS-1:0]             slot_walk;
  logic         [SLOTS-1:0]             slot_answer;
  logic         [SLOTS-1:0]             slot_follow;
  logic         [SLOTS-1:0]             slot_woken;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s]   = state_q[s] == SLOT_FREE;
      slot_send[s]   = (state_q[s] == SLOT_SEND) && !out_of_range_q[s];
      slot_done[s]   = state_q[s] == SLOT_DONE;
      slot_walk[s]   = state_q[s] == SLOT_WALK;
      slot_answer[s] = state_q[s] == SLOT_ANSWER;
      slot_follow[s] = state_q[s] == SLOT_FOLLOW;
    end
  end

  // A result reaching a slot goes stale on any bump, and on an invalidation only if the
  // invalidation covers the slot's context
  logic [SLOTS-1:0] slot_stale;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_stale[s] = bump_valid_i || (inval_taken_i && inval_covers_ctx(ctx_q[s], inval_i));
    end
  end

  // A walk result sat in the L2's output registers through its announcement cycle, so an
  // invalidation taken then covers it too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= slot_stale;
    end
  end

  // L2 signals of this TLB, per slot
  logic [SLOTS-1:0] walk_mask;
  logic [SLOTS-1:0] announce_mask;
  logic [SLOTS-1:0] compare_mask;
  logic [SLOTS-1:0] wake_mask;

  // A data TLB with fewer slots than the ports carry uses the lowest of them.
  if (IS_DTLB) begin : g_dtlb_mask
    logic unused_itlb_slots;
    assign walk_mask         = l2_walk_resp_i.dtlb_slots[SLOTS-1:0];
    assign announce_mask     = l2_announce_valid_i ? l2_announce_i.dtlb_slots[SLOTS-1:0] : '0;
    assign unused_itlb_slots = ^{l2_walk_resp_i.itlb_slots, l2_announce_i.itlb_slots};
    if (SLOTS < PORT_DTLB_SLOTS) begin : g_upper
      logic unused_upper_slots;
      assign unused_upper_slots = ^{l2_walk_resp_i.dtlb_slots[PORT_DTLB_SLOTS-1:SLOTS],
                                    l2_announce_i.dtlb_slots[PORT_DTLB_SLOTS-1:SLOTS]};
    end
  end else begin : g_itlb_mask
    logic unused_dtlb_slots;
    assign walk_mask         = l2_walk_resp_i.itlb_slots;
    assign announce_mask     = l2_announce_valid_i ? l2_announce_i.itlb_slots : '0;
    assign unused_dtlb_slots = ^{l2_walk_resp_i.dtlb_slots, l2_announce_i.dtlb_slots};
  end

  always_comb begin
    compare_mask = '0;
    wake_mask    = '0;
    for (int k = 0; k < 2; k++) begin
      compare_mine_o[k] = l2_compare_valid_i[k] && (l2_compare_i[k].dtlb == IS_DTLB);
      compare_slot_o[k] = l2_compare_i[k].slot[SLOT_W-1:0];
      for (int s = 0; s < SLOTS; s++) begin
        if (compare_mine_o[k] && (l2_compare_i[k].slot == L1_SLOT_W'(s))) begin
          compare_mask[s] = 1'b1;
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (l2_wake_valid_i && (l2_wake_i.dtlb == IS_DTLB) && (l2_wake_i.slot == L1_SLOT_W'(s))) begin
        wake_mask[s] = 1'b1;
      end
    end
  end

  // A refused slot woken in this cycle is offered at once
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_woken[s] = wake_mask[s] && (state_q[s] == SLOT_PARKED);
    end
  end

  // Free slots for the ports
  logic [SLOTS-1:0] free_low;
  logic [SLOTS-1:0] free_high;

  always_comb begin
    free_low  = lowest(slot_free);
    free_high = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_free[s]) begin
        free_high = '0;
        free_high[s] = 1'b1;
      end
    end
  end

  logic [PORTS-1:0][SLOTS-1:0] alloc_slot;

  always_comb begin
    alloc_slot[0] = alloc_valid_i[0] ? free_low : '0;
    for (int p = 1; p < PORTS; p++) begin
      alloc_slot[p] = alloc_valid_i[p] ? free_high : '0;
    end
  end

  // Merge onto a waiting slot of the same page and context. A slot in its answer cycle leads
  // nothing, because its outcome is decided in this cycle.
  logic [PORTS-1:0][SLOTS-1:0] same_page;
  logic [PORTS-1:0][SLOTS-1:0] merge_with;
  logic [PORTS-1:0][SLOTS-1:0] lead_match;
  logic [PORTS-1:0]            merge;
  logic [SLOTS-1:0]            can_lead;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      can_lead[s] = ((state_q[s] == SLOT_SEND) || (state_q[s] == SLOT_LOOKUP)
                     || (state_q[s] == SLOT_PARKED)
                     || ((state_q[s] == SLOT_WALK) && !(l2_walk_valid_i && walk_mask[s])))
                 && !out_of_range_q[s];
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        same_page[p][s] = (vpn_of(req_q[s].vaddr) == vpn_of(alloc_req_i[p].vaddr)) &&
            same_context(ctx_q[s], alloc_ctx_i[p]);
        merge_with[p][s] = can_lead[s] && same_page[p][s];
      end
    end
    lead_match = merge_with;

    // A store that misses together with a load of the same page follows the load's new slot
    for (int p = 1; p < PORTS; p++) begin
      logic pair_same;
      pair_same = (vpn_of(alloc_req_i[0].vaddr) == vpn_of(alloc_req_i[p].vaddr)) &&
          same_context(alloc_ctx_i[0], alloc_ctx_i[p]);
      if (!(|merge_with[p]) && !(|merge_with[0]) && alloc_valid_i[0] && !alloc_out_of_range_i[0]
          && pair_same) begin
        merge_with[p] = alloc_slot[0];
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      merge_with[p] = lowest(merge_with[p]);
      merge[p] = (|merge_with[p]) && !alloc_out_of_range_i[p];
    end
  end

  // Source slot of each slot's result, a follower taking its leader's
  logic [SLOTS-1:0][SLOT_W-1:0] source;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      source[s] = slot_follow[s] ? leader_q[s] : SLOT_W'(s);
    end
  end

  // Lookup answers reaching each slot in its answer cycle, and walk results
  logic       [SLOTS-1:0] lane_here;
  l2_status_e [SLOTS-1:0] lane_status;
  logic       [SLOTS-1:0] walk_here;
  logic       [SLOTS-1:0] walk_stale;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      lane_here[s]   = 1'b0;
      lane_status[s] = L2_STALE;
      for (int k = 0; k < 2; k++) begin
        if (l2_lookup_valid_i[k] && (l2_lookup_resp_i[k].dtlb == IS_DTLB)
            && (l2_lookup_resp_i[k].slot == L1_SLOT_W'(s)) && slot_answer[s]) begin
          lane_here[s]   = 1'b1;
          lane_status[s] = l2_lookup_resp_i[k].status;
        end
      end
      walk_here[s]  = l2_walk_valid_i && walk_mask[s] && slot_walk[s];
      walk_stale[s] = slot_stale[s] || stale_q[s];
    end
  end

  // Result of each slot. The lanes are compared with the registered source slot, so that no
  // slot multiplexer follows the L2 slot number.
  walk_result_t [SLOTS-1:0] result;
  logic         [SLOTS-1:0] result_from_hit;
  logic         [SLOTS-1:0] result_final;
  logic         [SLOTS-1:0] lookup_group;
  logic         [SLOTS-1:0] walk_group;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic source_hit;
      source_hit         = 1'b0;
      lookup_group[s]    = slot_answer[source[s]];
      walk_group[s]      = l2_walk_valid_i && walk_mask[source[s]] && slot_walk[source[s]];
      result[s]          = l2_walk_resp_i.result;
      result_from_hit[s] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (l2_lookup_valid_i[k] && (l2_lookup_resp_i[k].dtlb == IS_DTLB)
            && (l2_lookup_resp_i[k].slot == L1_SLOT_W'(source[s])) && lookup_group[s]) begin
          result[s]          = '0;
          result[s].status   = WALK_LEAF;
          result[s].entry    = l2_lookup_resp_i[k].entry;
          result_from_hit[s] = 1'b1;
          source_hit         = l2_lookup_resp_i[k].status == L2_HIT;
        end
      end
      result_final[s] = (source_hit && !slot_stale[s]) || (walk_group[s] && !walk_stale[s]);
    end
  end

  // A cached entry has no guest physical address, so a denial found on an L2 hit is walked
  // again before it is reported
  logic [SLOTS-1:0] resend_d;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic denied;
      denied = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (l2_lookup_valid_i[k] && (l2_lookup_resp_i[k].dtlb == IS_DTLB)
            && (l2_lookup_resp_i[k].slot == L1_SLOT_W'(source[s]))) begin
          denied = entry_check(l2_lookup_resp_i[k].entry, req_q[s].access, req_q[s].hlvx,
                               ctx_q[s]) != WALK_LEAF;
        end
      end
      resend_d[s] = result_from_hit[s] && denied;
    end
  end

  // Order of the misses of one port, page and context. Column s of ahead_q marks the slots
  // taken before s with the same port, page and context, and s never answers while one of them
  // is still taken. Its result waits in SLOT_DONE instead.
  logic [SLOTS-1:0][SLOTS-1:0] ahead_q;
  logic [SLOTS-1:0]            behind;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOTS-1:0] taken_ahead;
      for (int j = 0; j < SLOTS; j++) begin
        taken_ahead[j] = ahead_q[j][s] && !slot_free[j];
      end
      behind[s] = |taken_ahead;
    end
  end

  // Answers
  logic [SLOTS-1:0] answered;

  pgo_l1_answer #(
      .SLOTS  (SLOTS),
      .PORTS  (PORTS),
      .IS_DTLB(IS_DTLB)
  ) u_answer (
      .slot_done_i       (slot_done),
      .behind_i          (behind),
      .done_stale_i      (slot_stale & ~out_of_range_q),
      .held_hit_i        (held_hit_q),
      .lookup_group_i    (lookup_group),
      .walk_group_i      (walk_group),
      .source_i          (source),
      .port_i            (port_q),
      .older_i           (older_q),
      .req_i             (req_q),
      .ctx_i             (ctx_q),
      .out_of_range_i    (out_of_range_q),
      .done_result_i     (result_q),
      .l2_lookup_valid_i (l2_lookup_valid_i),
      .l2_lookup_resp_i  (l2_lookup_resp_i),
      .l2_walk_result_i  (l2_walk_resp_i.result),
      .slot_stale_i      (slot_stale),
      .walk_stale_i      (walk_stale),
      .answered_o        (answered),
      .answer_valid_o    (answer_valid_o),
      .answer_o          (answer_o),
      .epoch_copy_i      (epoch_copy_i),
      .answer_enclave_o  (answer_enclave_o),
      .answer_epoch_o    (answer_epoch_o),
      .answer_log_valid_o(answer_log_valid_o),
      .answer_log_o      (answer_log_o)
  );

  // L2 offers. A woken slot goes first, from its wake-up cycle on, then the others in
  // round-robin order from the slot after the last one taken. A new miss is offered on its port's channel in the cycle it
  // misses when no slot waits. Offers never wait for ready, which comes from the L2 grant.
  logic [CHANNELS-1:0][SLOTS-1:0] channel_pick;
  logic [CHANNELS-1:0]            channel_new;
  logic [   SLOTS-1:0]            sent;
  logic [   PORTS-1:0]            alloc_sent;
  logic [   SLOTS-1:0]            upper_q;
  logic [   SLOTS-1:0]            upper_d;
  logic                           upper_load;

  always_comb begin
    logic [SLOTS-1:0] available;
    available = slot_send | slot_woken;
    for (int k = 0; k < CHANNELS; k++) begin
      if ((available & (woken_q | slot_woken)) != '0) begin
        channel_pick[k] = lowest(available & (woken_q | slot_woken));
      end else begin
        channel_pick[k] = first_from(available, upper_q);
      end
      available = available & ~channel_pick[k];
      channel_new[k] = ((slot_send | slot_woken) == '0) && (k < PORTS) && alloc_valid_i[k] && !merge[k]
                    && !alloc_out_of_range_i[k];

      l2_req_o[k] = '0;
      if (channel_new[k]) begin
        l2_req_o[k].vpn        = vpn_of(alloc_req_i[k].vaddr);
        l2_req_o[k].ctx        = alloc_ctx_i[k];
        l2_req_o[k].force_walk = alloc_force_walk_i[k];
        l2_req_o[k].slot       = L1_SLOT_W'(index_of(alloc_slot[k]));
      end else begin
        for (int s = 0; s < SLOTS; s++) begin
          if (channel_pick[k][s]) begin
            l2_req_o[k].vpn        = vpn_of(req_q[s].vaddr);
            l2_req_o[k].ctx        = ctx_q[s];
            l2_req_o[k].force_walk = force_walk_q[s];
          end
        end
        l2_req_o[k].slot = L1_SLOT_W'(index_of(channel_pick[k]));
      end
      l2_req_o[k].dtlb  = IS_DTLB;
      l2_req_valid_o[k] = (|channel_pick[k]) || channel_new[k];
    end
  end

  // An offer not taken keeps its place at the head of the round-robin order
  always_comb begin
    sent       = '0;
    alloc_sent = '0;
    upper_d    = upper_q;
    upper_load = 1'b0;
    for (int k = 0; k < CHANNELS; k++) begin
      if (l2_req_ready_i[k]) begin
        sent = sent | channel_pick[k];
        if (k < PORTS) begin
          alloc_sent[k] = channel_new[k];
        end
        if (channel_pick[k] != '0) begin
          upper_d    = ~(channel_pick[k] | (channel_pick[k] - SLOTS'(1'b1)));
          upper_load = 1'b1;
        end
      end
    end
    if ((channel_pick[0] != '0) && !l2_req_ready_i[0]) begin
      upper_d    = ~(channel_pick[0] - SLOTS'(1'b1));
      upper_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '0;
    end else if (upper_load) begin
      upper_q <= upper_d;
    end
  end

  // Slot transitions
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      state_d[s]      = state_q[s];
      force_walk_d[s] = force_walk_q[s];
      walked_d[s]     = walked_q[s];
      woken_d[s]      = woken_q[s];
      held_hit_d[s]   = held_hit_q[s];

      case (state_q[s])
        SLOT_SEND: begin
          // An out-of-range request is never offered to the L2. Its slot answers the range fault
          // from the registered request, so it takes no L2 lookup and no miss-queue entry.
          if (out_of_range_q[s]) begin
            state_d[s] = SLOT_DONE;
          end else if (sent[s]) begin
            state_d[s] = SLOT_LOOKUP;
            woken_d[s] = 1'b0;
          end
        end
        SLOT_LOOKUP: begin
          if (compare_mask[s]) begin
            state_d[s] = SLOT_ANSWER;
          end
        end
        SLOT_ANSWER: begin
          if (!lane_here[s] || (lane_status[s] == L2_STALE)
              || ((lane_status[s] == L2_HIT) && slot_stale[s])) begin
            state_d[s] = SLOT_SEND;
          end else if (lane_status[s] == L2_QUEUED) begin
            state_d[s] = SLOT_WALK;
          end else if (lane_status[s] == L2_REFUSED) begin
            state_d[s] = SLOT_PARKED;
          end
        end
        SLOT_WALK: begin
          if (walk_here[s] && walk_stale[s]) begin
            state_d[s] = SLOT_SEND;
          end
        end
        SLOT_PARKED: begin
          if (sent[s]) begin
            state_d[s] = SLOT_LOOKUP;
          end else if (wake_mask[s]) begin
            state_d[s] = SLOT_SEND;
            woken_d[s] = 1'b1;
          end
        end
        SLOT_DONE: begin
          if (answered[s]) begin
            state_d[s] = SLOT_FREE;
          end else if (slot_stale[s] && !out_of_range_q[s]) begin
            // A finished answer that has not left by a bump or a covering invalidation is
            // fetched again. A range fault reads no entry, so it stays.
            state_d[s] = SLOT_SEND;
          end
        end
        default: begin
        end
      endcase

      if (result_final[s]) begin
        walked_d[s] = !result_from_hit[s];
        if (resend_d[s]) begin
          state_d[s]      = SLOT_SEND;
          force_walk_d[s] = 1'b1;
        end else if (answered[s]) begin
          state_d[s] = SLOT_FREE;
        end else begin
          state_d[s]    = SLOT_DONE;
          held_hit_d[s] = result_from_hit[s];
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (alloc_slot[p][s]) begin
          if (merge[p]) begin
            state_d[s] = SLOT_FOLLOW;
          end else if (alloc_sent[p]) begin
            state_d[s] = SLOT_LOOKUP;
          end else begin
            state_d[s] = SLOT_SEND;
          end
          force_walk_d[s] = alloc_force_walk_i[p];
          walked_d[s]     = 1'b0;
          woken_d[s]      = 1'b0;
          held_hit_d[s]   = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {SLOTS{SLOT_FREE}};
      force_walk_q <= '0;
      walked_q     <= '0;
      woken_q      <= '0;
      held_hit_q   <= '0;
      turn_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      force_walk_q <= force_walk_d;
      walked_q     <= walked_d;
      woken_q      <= woken_d;
      held_hit_q   <= held_hit_d;
      turn_q       <= !turn_q;
    end
  end

  // Ready terms of the next cycle. A port's ready register is loaded low when one of its slots
  // may load the response register in the next cycle: the slot or its leader is in the compare
  // cycle now, a walk result for it is announced now, a range fault is coded now, or two or
  // more of its slots can answer now, so that one may be left over. A request that misses now
  // counts with the leader that it follows. The terms use no outcome of this cycle's answers,
  // so a slot that an answer frees counts from the cycle after. They are formed for each
  // combination of this cycle's allocations and picked by them last, because an allocation
  // follows the core's request through the whole lookup.
  logic [SLOTS-1:0] leader_due;
  logic [SLOTS-1:0] answer_ready;
  logic [SLOTS-1:0] answer_candidate;
  logic [SLOTS-1:0] range_coded;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      leader_due[s]   = compare_mask[s] || announce_mask[s];
      answer_ready[s] = slot_done[s] || lookup_group[s] || walk_group[s];
      range_coded[s]  = (state_q[s] == SLOT_SEND) && out_of_range_q[s];
    end
  end

  // A slot behind an older one counts only while every slot still ahead of it can answer now,
  // because it can answer in the next cycle only after the last of them answers in this one.
  // A slot that waits behind a walk therefore leaves ready up.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOTS-1:0] waiting_ahead;
      for (int j = 0; j < SLOTS; j++) begin
        waiting_ahead[j] = ahead_q[j][s] && !slot_free[j] && !answer_ready[j];
      end
      answer_candidate[s] = answer_ready[s] && !(|waiting_ahead);
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [SLOTS-1:0] mine;
      logic [SLOTS-1:0] led;
      logic             follow_due;
      for (int s = 0; s < SLOTS; s++) begin
        mine[s] = !slot_free[s] && (port_q[s] == PORT_W'(p));
        led[s]  = leader_due[source[s]];
      end
      follow_due = (|(lowest(lead_match[p]) & leader_due)) && !alloc_out_of_range_i[p];
      port_due_next_o[p] = (|(mine & (led | range_coded))) || several(mine & answer_candidate) ||
          (alloc_valid_i[p] && follow_due);
    end
  end

  if (PORTS == 1) begin : g_one_port_next
    logic [1:0] any_free;

    assign any_free[0] = |slot_free;
    assign any_free[1] = |(slot_free & ~free_low);
    assign port_free_next_o[0] = any_free[alloc_valid_i[0]];
  end else begin : g_two_ports_next
    logic [3:0] any_free;
    logic [3:0] many_free;

    always_comb begin
      for (int a = 0; a < 4; a++) begin
        logic [SLOTS-1:0] left;
        left = slot_free & ~(a[0] ? free_low : '0) & ~(a[1] ? free_high : '0);
        any_free[a] = |left;
        many_free[a] = several(left);
      end
    end

    // With a single free slot and two ports, the ports take turns so that neither starves. The
    // turn flips every cycle, so the next cycle's turn is the inverse of this one's.
    assign port_free_next_o[0] = many_free[alloc_valid_i] || (any_free[alloc_valid_i] && turn_q);
    assign port_free_next_o[1] = many_free[alloc_valid_i] || (any_free[alloc_valid_i] && !turn_q);
  end

  // Request, context and age, loaded at allocation
  logic [SLOTS-1:0]            slot_load;
  logic [SLOTS-1:0][SLOTS-1:0] slot_older;
  logic [SLOTS-1:0][SLOTS-1:0] slot_ahead;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic                    load;
    logic       [PORT_W-1:0] load_port;
    logic       [ SLOTS-1:0] load_older;
    logic       [ SLOTS-1:0] load_ahead;
    logic       [SLOT_W-1:0] load_leader;
    logic                    load_out_of_range;
    xlate_req_t              load_req;
    xlate_ctx_t              load_ctx;

    assign slot_load[s]  = load;
    assign slot_older[s] = load_older;
    assign slot_ahead[s] = load_ahead;

    // A request out of range reads no page and answers in a fixed two cycles, so it takes no
    // part in the order of a page
    always_comb begin
      load              = 1'b0;
      load_port         = '0;
      load_leader       = '0;
      load_older        = ~slot_free;
      load_ahead        = '0;
      load_out_of_range = 1'b0;
      load_req          = '0;
      load_ctx          = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (alloc_slot[p][s]) begin
          load              = 1'b1;
          load_port         = PORT_W'(p);
          load_leader       = index_of(merge_with[p]);
          load_out_of_range = alloc_out_of_range_i[p];
          load_req          = alloc_req_i[p];
          load_ctx          = alloc_ctx_i[p];
          for (int q = 0; q < p; q++) begin
            load_older = load_older | alloc_slot[q];
          end
          for (int j = 0; j < SLOTS; j++) begin
            load_ahead[j] = !slot_free[j] && (port_q[j] == PORT_W'(p)) && !out_of_range_q[j]
                         && !alloc_out_of_range_i[p] && same_page[p][j];
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_q[s]         <= '0;
        out_of_range_q[s] <= 1'b0;
        leader_q[s]       <= '0;
      end else if (load) begin
        port_q[s]         <= load_port;
        out_of_range_q[s] <= load_out_of_range;
        leader_q[s]       <= load_leader;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        req_q[s] <= load_req;
        ctx_q[s] <= load_ctx;
      end
      if (result_final[s] && !resend_d[s] && !answered[s]) begin
        result_q[s] <= result[s];
      end
    end
  end

  // Column s says which slots are older than s; row s is cleared when s is taken again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
      ahead_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (slot_load[s]) begin
            older_q[j][s] <= slot_older[s][j] && (j != s);
            ahead_q[j][s] <= slot_ahead[s][j];
          end else if (slot_load[j]) begin
            older_q[j][s] <= 1'b0;
            ahead_q[j][s] <= 1'b0;
          end
        end
      end
    end
  end

  // Slot state for the fill ports
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_vpn_o[s] = vpn_of(req_q[s].vaddr);
    end
  end

  assign slot_ctx_o   = ctx_q;
  assign walk_slots_o = walk_mask & slot_walk;
  assign walk_stale_o = |(walk_slots_o & walk_stale);

  // A walk result waiting in a finished slot keeps a bump from taking effect, unless the slot
  // waits behind an older one. That older slot's walk may need an ownership check, which the
  // bump's hold stops, so the bump goes ahead and drops the waiting result instead.
  assign walk_held_o  = |(walked_q & slot_done & ~behind);

endmodule
