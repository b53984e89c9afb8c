// Miss queue of the second-level TLB. In its answer cycle a lookup that misses joins a
// queued or walking entry with the same page and context, takes a free entry, or is refused
// and listed. While refused slots are listed, free entries are kept for them in the order of
// refusal and each slot is woken in turn. A completion is announced to the L1s in the next
// cycle and delivered in the one after, and the entry stays until its fill has read its set.

module pgo_l2_missq
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Lookups in their answer cycle, and the misses among them
    input  logic          [        L2_LANES-1:0] lookup_valid_i,
    input  l2_req_t       [        L2_LANES-1:0] lookup_req_i,
    input  logic          [        L2_LANES-1:0] miss_valid_i,
    output l2_status_e    [        L2_LANES-1:0] miss_status_o,
    // Walk requests
    output logic                                 l2_ptw_walk_valid_o,
    input  logic                                 ptw_l2_walk_ready_i,
    output walk_req_t                            l2_ptw_walk_req_o,
    // Walk completions
    input  logic                                 ptw_l2_walk_valid_i,
    input  walk_resp_t                           ptw_l2_walk_resp_i,
    // Completions and wake-ups to the L1s
    output logic                                 l2_tlb_announce_valid_o,
    output l2_slots_t                            l2_tlb_announce_o,
    output logic                                 l2_tlb_walk_valid_o,
    output l2_walk_resp_t                        l2_tlb_walk_resp_o,
    output logic                                 l2_tlb_wake_valid_o,
    output l2_slot_t                             l2_tlb_wake_o,
    output logic                                 l2_epoch_busy_o,
    // Fills
    input  logic                                 stale_i,
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_sram_o,
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_super_o,
    output tlb_entry_t    [MISS_QUEUE_DEPTH-1:0] fill_entry_o,
    input  logic          [MISS_QUEUE_DEPTH-1:0] fill_release_i
);

  localparam int unsigned ITLB_SLOT_W = $clog2(ITLB_SLOTS);
  localparam int unsigned DTLB_SLOT_W = $clog2(PORT_DTLB_SLOTS);
  localparam int unsigned LIST_W = $clog2(L1_SLOTS + 1);

  mq_state_e  [MISS_QUEUE_DEPTH-1:0] state_q;
  mq_entry_t  [MISS_QUEUE_DEPTH-1:0] entry_q;
  l2_slot_t   [MISS_QUEUE_DEPTH-1:0] kept_q;
  logic       [MISS_QUEUE_DEPTH-1:0] fill_q;
  tlb_entry_t [MISS_QUEUE_DEPTH-1:0] fill_entry_q;

  // Refused slots, oldest first
  l2_slot_t   [        L1_SLOTS-1:0] list_q;
  logic       [          LIST_W-1:0] list_count_q;
  logic                              list_busy;

  assign list_busy = list_count_q != '0;

  function automatic logic [ITLB_SLOTS-1:0] itlb_bit(logic dtlb, logic [ITLB_SLOT_W-1:0] slot);
    logic [ITLB_SLOTS-1:0] mask;
    mask = '0;
    if (!dtlb) begin
      mask[slot] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [PORT_DTLB_SLOTS-1:0] dtlb_bit(logic dtlb, logic [DTLB_SLOT_W-1:0] slot);
    logic [PORT_DTLB_SLOTS-1:0] mask;
    mask = '0;
    if (dtlb) begin
      mask[slot] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [MQ_INDEX_W-1:0] lowest_index(logic [MISS_QUEUE_DEPTH-1:0] request);
    logic [MQ_INDEX_W-1:0] index;
    index = '0;
    for (int entry = MISS_QUEUE_DEPTH - 1; entry >= 0; entry--) begin
      if (request[entry]) begin
        index = MQ_INDEX_W'(entry);
      end
    end
    return index;
  endfunction

  // Entries that free in this cycle may be taken in it. A written or dropped fill clears the
  // entry's fill flag and frees it in the next cycle, so that the fill port decision, which
  // follows the lookup grant and the sweep, stays off the lanes' decisions.
  logic [MISS_QUEUE_DEPTH-1:0] free;
  logic [MISS_QUEUE_DEPTH-1:0] release_now;
  logic [MISS_QUEUE_DEPTH-1:0] available;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      free[index]        = state_q[index] == MQ_FREE;
      release_now[index] = (state_q[index] == MQ_DONE) && !fill_q[index];
    end
    available = free | release_now;
  end

  // Joins, and the entries kept for the woken slots of the lanes
  logic [L2_LANES-1:0][MISS_QUEUE_DEPTH-1:0] lane_merge;
  logic [L2_LANES-1:0][MISS_QUEUE_DEPTH-1:0] lane_kept;
  logic                                      lanes_same;

  always_comb begin
    lanes_same = (lookup_req_i[1].vpn == lookup_req_i[0].vpn) &&
        same_context(lookup_req_i[1].ctx, lookup_req_i[0].ctx);
    for (int lane = 0; lane < L2_LANES; lane++) begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        lane_merge[lane][index] = ((state_q[index] == MQ_WAIT) || (state_q[index] == MQ_WALK))
            && (entry_q[index].vpn == lookup_req_i[lane].vpn)
            && same_context(entry_q[index].ctx, lookup_req_i[lane].ctx);
        lane_kept[lane][index] = lookup_valid_i[lane] && (state_q[index] == MQ_KEPT)
            && (kept_q[index].dtlb == lookup_req_i[lane].dtlb)
            && (kept_q[index].slot == lookup_req_i[lane].slot);
      end
    end
  end

  // Decisions: join, take the kept entry, take a free one, or refuse. Lane 1 sees lane 0's.
  logic [L2_LANES-1:0]                 lane_new;
  logic [L2_LANES-1:0][MQ_INDEX_W-1:0] lane_index;
  logic [L2_LANES-1:0]                 lane_refused;
  logic [L2_LANES-1:0]                 lane_pass;

  always_comb begin
    logic [MISS_QUEUE_DEPTH-1:0] left;
    lane_new      = '0;
    lane_index    = '0;
    lane_refused  = '0;
    lane_pass     = '0;
    miss_status_o = {L2_LANES{L2_QUEUED}};

    if (miss_valid_i[0] && (lane_merge[0] == '0)) begin
      if (lane_kept[0] != '0) begin
        lane_new[0]   = 1'b1;
        lane_index[0] = lowest_index(lane_kept[0]);
      end else if (!list_busy && (available != '0)) begin
        lane_new[0]   = 1'b1;
        lane_index[0] = lowest_index(available);
      end else begin
        lane_refused[0] = 1'b1;
      end
    end

    // An entry that lane 0's woken slot passes on is free for lane 1 when nothing is listed
    left = available;
    if ((lane_kept[0] != '0) && !lane_new[0]) begin
      left = left | lane_kept[0];
    end
    if (lane_new[0]) begin
      left[lane_index[0]] = 1'b0;
    end
    if (miss_valid_i[1] && (lane_merge[1] == '0) && !(lane_new[0] && lanes_same)) begin
      if (lane_kept[1] != '0) begin
        lane_new[1]   = 1'b1;
        lane_index[1] = lowest_index(lane_kept[1]);
      end else if (!list_busy && !lane_refused[0] && (left != '0)) begin
        lane_new[1]   = 1'b1;
        lane_index[1] = lowest_index(left);
      end else begin
        lane_refused[1] = 1'b1;
      end
    end

    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_refused[lane]) begin
        miss_status_o[lane] = L2_REFUSED;
      end
      // Any answer to a woken slot that does not take its entry passes the entry on
      lane_pass[lane] = (lane_kept[lane] != '0) && !lane_new[lane];
    end
  end

  // Keep a free, freeing or passed-on entry for the oldest refused slot, one a cycle
  logic [MISS_QUEUE_DEPTH-1:0] passed;
  logic [MISS_QUEUE_DEPTH-1:0] keep_candidates;
  logic                        keep;
  logic [      MQ_INDEX_W-1:0] keep_index;

  always_comb begin
    passed = '0;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_pass[lane]) begin
        passed = passed | lane_kept[lane];
      end
    end
    keep_candidates = free | release_now | passed;
    keep            = list_busy && (keep_candidates != '0);
    keep_index      = lowest_index(keep_candidates);
  end

  // Refused list: the woken head leaves, then this cycle's refusals join in lane order
  logic [LIST_W-1:0] list_left;

  always_comb begin
    list_left = list_count_q - LIST_W'(keep);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q       <= '0;
      list_count_q <= '0;
    end else begin
      l2_slot_t [L1_SLOTS-1:0] list_next;
      logic     [  LIST_W-1:0] tail;
      list_next = list_q;
      if (keep) begin
        for (int position = 0; position < L1_SLOTS - 1; position++) begin
          list_next[position] = list_q[position+1];
        end
      end
      tail = list_left;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (lane_refused[lane]) begin
          list_next[tail] = '{dtlb: lookup_req_i[lane].dtlb, slot: lookup_req_i[lane].slot};
          tail            = tail + LIST_W'(1);
        end
      end
      list_q       <= list_next;
      list_count_q <= tail;
    end
  end

  // Wake-up of the slot that an entry is kept for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_tlb_wake_valid_o <= 1'b0;
      l2_tlb_wake_o       <= '0;
    end else begin
      l2_tlb_wake_valid_o <= keep;
      if (keep) begin
        l2_tlb_wake_o <= list_q[0];
      end
    end
  end

  // Walk request, held until taken
  logic                  hold_q;
  logic [MQ_INDEX_W-1:0] hold_index_q;
  logic [MQ_INDEX_W-1:0] pointer_q;
  logic                  pick_valid;
  logic [MQ_INDEX_W-1:0] pick_index;
  logic [MQ_INDEX_W-1:0] walk_index;
  logic                  walk_taken;

  always_comb begin
    pick_valid = 1'b0;
    pick_index = '0;
    for (int offset = MISS_QUEUE_DEPTH - 1; offset >= 0; offset--) begin
      if (state_q[pointer_q+MQ_INDEX_W'(offset)] == MQ_WAIT) begin
        pick_valid = 1'b1;
        pick_index = pointer_q + MQ_INDEX_W'(offset);
      end
    end
  end

  assign walk_index              = hold_q ? hold_index_q : pick_index;
  assign l2_ptw_walk_valid_o     = hold_q || pick_valid;
  assign l2_ptw_walk_req_o.index = walk_index;
  assign l2_ptw_walk_req_o.vpn   = entry_q[walk_index].vpn;
  assign l2_ptw_walk_req_o.ctx   = entry_q[walk_index].ctx;
  assign walk_taken              = l2_ptw_walk_valid_o && ptw_l2_walk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_index_q <= '0;
      pointer_q    <= '0;
    end else begin
      hold_q <= l2_ptw_walk_valid_o && !ptw_l2_walk_ready_i;
      if (l2_ptw_walk_valid_o && !ptw_l2_walk_ready_i) begin
        hold_index_q <= walk_index;
      end
      if (walk_taken) begin
        pointer_q <= walk_index + MQ_INDEX_W'(1);
      end
    end
  end

  // Entry state
  logic                  completion;
  logic [MQ_INDEX_W-1:0] completion_index;

  assign completion       = ptw_l2_walk_valid_i;
  assign completion_index = ptw_l2_walk_resp_i.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {MISS_QUEUE_DEPTH{MQ_FREE}};
      fill_q  <= '0;
      kept_q  <= '0;
    end else begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        if (release_now[index]) begin
          state_q[index] <= MQ_FREE;
        end
        if (fill_release_i[index] || stale_i) begin
          fill_q[index] <= 1'b0;
        end
        // A completed walk's fill is ready from the next cycle
        if (completion && (completion_index == MQ_INDEX_W'(index))) begin
          state_q[index] <= MQ_DONE;
          fill_q[index]  <= (ptw_l2_walk_resp_i.result.status == WALK_LEAF)
              && !stale_i;
        end
        if (walk_taken && (walk_index == MQ_INDEX_W'(index))) begin
          state_q[index] <= MQ_WALK;
        end
        if (passed[index]) begin
          state_q[index] <= MQ_FREE;
        end
        for (int lane = 0; lane < L2_LANES; lane++) begin
          if (lane_new[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
            state_q[index] <= MQ_WAIT;
          end
        end
        if (keep && (keep_index == MQ_INDEX_W'(index))) begin
          state_q[index] <= MQ_KEPT;
          kept_q[index]  <= list_q[0];
        end
      end
    end
  end

  // Entry payload: context on a new walk, slots on a new walk or a join
  logic [MISS_QUEUE_DEPTH-1:0][ITLB_SLOTS-1:0] itlb_next;
  logic [MISS_QUEUE_DEPTH-1:0][PORT_DTLB_SLOTS-1:0] dtlb_next;
  logic [MISS_QUEUE_DEPTH-1:0]                 slots_load;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      slots_load[index] = 1'b0;
      itlb_next[index]  = entry_q[index].itlb_slots;
      dtlb_next[index]  = entry_q[index].dtlb_slots;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (lane_new[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
          slots_load[index] = 1'b1;
          itlb_next[index] =
              itlb_bit(lookup_req_i[lane].dtlb, lookup_req_i[lane].slot[ITLB_SLOT_W-1:0]);
          dtlb_next[index] =
              dtlb_bit(lookup_req_i[lane].dtlb, lookup_req_i[lane].slot[DTLB_SLOT_W-1:0]);
        end
      end
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (miss_valid_i[lane] && lane_merge[lane][index]) begin
          slots_load[index] = 1'b1;
          itlb_next[index] = itlb_next[index] |
              itlb_bit(lookup_req_i[lane].dtlb, lookup_req_i[lane].slot[ITLB_SLOT_W-1:0]);
          dtlb_next[index] = dtlb_next[index] |
              dtlb_bit(lookup_req_i[lane].dtlb, lookup_req_i[lane].slot[DTLB_SLOT_W-1:0]);
        end
      end
      if (lane_new[0] && (lane_index[0] == MQ_INDEX_W'(index)) && miss_valid_i[1]
          && (lane_merge[1] == '0) && lanes_same) begin
        itlb_next[index] = itlb_next[index] |
            itlb_bit(lookup_req_i[1].dtlb, lookup_req_i[1].slot[ITLB_SLOT_W-1:0]);
        dtlb_next[index] = dtlb_next[index] |
            dtlb_bit(lookup_req_i[1].dtlb, lookup_req_i[1].slot[DTLB_SLOT_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        for (int lane = 0; lane < L2_LANES; lane++) begin
          if (lane_new[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
            entry_q[index].vpn <= lookup_req_i[lane].vpn;
            entry_q[index].ctx <= lookup_req_i[lane].ctx;
          end
        end
        if (slots_load[index]) begin
          entry_q[index].itlb_slots <= itlb_next[index];
          entry_q[index].dtlb_slots <= dtlb_next[index];
        end
      end
    end
  end

  // Leaf results wait here for their fill
  always_ff @(posedge clk_i) begin
    if (completion) begin
      fill_entry_q[completion_index] <= ptw_l2_walk_resp_i.result.entry;
    end
  end

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      fill_sram_o[index]  = (state_q[index] == MQ_DONE) && fill_q[index]
          && ((fill_entry_q[index].size == SIZE_4K) || (fill_entry_q[index].size == SIZE_64K));
      fill_super_o[index] = (state_q[index] == MQ_DONE) && fill_q[index]
          && (fill_entry_q[index].size != SIZE_4K) && (fill_entry_q[index].size != SIZE_64K);
    end
  end

  assign fill_entry_o = fill_entry_q;

  // Completion announced with the masks as they stand after its own cycle's joins, and
  // delivered from a copy in the next cycle, because the entry may be taken again by then
  logic                          forward_q;
  logic         [MQ_INDEX_W-1:0] forward_index_q;
  walk_result_t                  forward_result_q;
  logic                          deliver_q;
  l2_slots_t                     deliver_slots_q;
  walk_result_t                  deliver_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q       <= 1'b0;
      forward_index_q <= '0;
      deliver_q       <= 1'b0;
    end else begin
      forward_q <= completion;
      if (completion) begin
        forward_index_q <= completion_index;
      end
      deliver_q <= forward_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (completion) begin
      forward_result_q <= ptw_l2_walk_resp_i.result;
    end
    if (forward_q) begin
      deliver_slots_q  <= l2_tlb_announce_o;
      deliver_result_q <= forward_result_q;
    end
  end

  assign l2_tlb_announce_valid_o       = forward_q;
  assign l2_tlb_announce_o.itlb_slots  = entry_q[forward_index_q].itlb_slots;
  assign l2_tlb_announce_o.dtlb_slots  = entry_q[forward_index_q].dtlb_slots;
  assign l2_tlb_walk_valid_o           = deliver_q;
  assign l2_tlb_walk_resp_o.itlb_slots = deliver_slots_q.itlb_slots;
  assign l2_tlb_walk_resp_o.dtlb_slots = deliver_slots_q.dtlb_slots;
  assign l2_tlb_walk_resp_o.result     = deliver_result_q;

  // Results between the completion and the L1 slots
  assign l2_epoch_busy_o               = forward_q || deliver_q;

endmodule
