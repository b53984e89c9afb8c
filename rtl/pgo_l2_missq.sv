// Miss queue of the second-level TLB. A lookup that misses joins a queued or
// walking entry with the same page and context, or takes a free entry, and its
// L1 slot is ORed into that entry's masks. Entries go to the walkers in turn; a
// completion is forwarded to the L1s in the next cycle with the masks, and the
// entry stays until its fill is written or dropped.

module pgo_l2_missq
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Misses from the compare stage
    input  logic          [        L2_LANES-1:0] miss_valid_i,
    input  l2_req_t       [        L2_LANES-1:0] miss_req_i,
    output l2_status_e    [        L2_LANES-1:0] miss_status_o,
    // Walk requests
    output logic                                 l2_ptw_walk_valid_o,
    input  logic                                 ptw_l2_walk_ready_i,
    output walk_req_t                            l2_ptw_walk_req_o,
    // Walk completions
    input  logic                                 ptw_l2_walk_valid_i,
    input  walk_resp_t                           ptw_l2_walk_resp_i,
    // Completions to the L1s
    output logic                                 l2_tlb_walk_valid_o,
    output l2_walk_resp_t                        l2_tlb_walk_resp_o,
    output logic                                 l2_tlb_queue_freed_o,
    // Fills
    input  logic                                 stale_i,
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_sram_o,
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_super_o,
    output tlb_entry_t    [MISS_QUEUE_DEPTH-1:0] fill_entry_o,
    input  logic          [MISS_QUEUE_DEPTH-1:0] fill_release_i
);

  mq_state_e  [MISS_QUEUE_DEPTH-1:0] state_q;
  mq_entry_t  [MISS_QUEUE_DEPTH-1:0] entry_q;
  logic       [MISS_QUEUE_DEPTH-1:0] fill_q;
  tlb_entry_t [MISS_QUEUE_DEPTH-1:0] fill_entry_q;

  // Slot masks of one request
  localparam int unsigned ITLB_SLOT_W = $clog2(ITLB_SLOTS);
  localparam int unsigned DTLB_SLOT_W = $clog2(DTLB_SLOTS);

  function automatic logic [ITLB_SLOTS-1:0] itlb_bit(logic dtlb, logic [ITLB_SLOT_W-1:0] slot);
    logic [ITLB_SLOTS-1:0] mask;
    mask = '0;
    if (!dtlb) begin
      mask[slot] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [DTLB_SLOTS-1:0] dtlb_bit(logic dtlb, logic [DTLB_SLOT_W-1:0] slot);
    logic [DTLB_SLOTS-1:0] mask;
    mask = '0;
    if (dtlb) begin
      mask[slot] = 1'b1;
    end
    return mask;
  endfunction

  // Merge and allocation
  logic [        L2_LANES-1:0][MISS_QUEUE_DEPTH-1:0] lane_merge;
  logic [        L2_LANES-1:0]                       lane_alloc;
  logic [        L2_LANES-1:0][      MQ_INDEX_W-1:0] lane_index;
  logic                                              lanes_same;
  logic [MISS_QUEUE_DEPTH-1:0]                       free;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      free[index] = (state_q[index] == MQ_FREE);
    end
    lanes_same = (miss_req_i[1].vpn == miss_req_i[0].vpn) && (miss_req_i[1].ctx == miss_req_i[0].ctx);
    for (int lane = 0; lane < L2_LANES; lane++) begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        lane_merge[lane][index] = ((state_q[index] == MQ_WAIT) || (state_q[index] == MQ_WALK))
            && (entry_q[index].vpn == miss_req_i[lane].vpn)
            && (entry_q[index].ctx == miss_req_i[lane].ctx);
      end
    end

    lane_alloc    = '0;
    lane_index    = '0;
    miss_status_o = {L2_LANES{L2_QUEUED}};

    // Lane 0
    if (miss_valid_i[0] && (lane_merge[0] == '0)) begin
      if (free != '0) begin
        lane_alloc[0] = 1'b1;
        for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
          if (free[index]) begin
            lane_index[0] = MQ_INDEX_W'(index);
          end
        end
      end else begin
        miss_status_o[0] = L2_REFUSED;
      end
    end

    // Lane 1 joins lane 0's new entry when both ask for one page and context
    if (miss_valid_i[1] && (lane_merge[1] == '0) && !(lane_alloc[0] && lanes_same)) begin
      miss_status_o[1] = L2_REFUSED;
      for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
        if (free[index] && !(lane_alloc[0] && (lane_index[0] == MQ_INDEX_W'(index)))) begin
          lane_alloc[1]    = 1'b1;
          lane_index[1]    = MQ_INDEX_W'(index);
          miss_status_o[1] = L2_QUEUED;
        end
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
  logic [MISS_QUEUE_DEPTH-1:0] release_now;
  logic                        completion;
  logic [      MQ_INDEX_W-1:0] completion_index;

  assign completion       = ptw_l2_walk_valid_i;
  assign completion_index = ptw_l2_walk_resp_i.index;

  // A fault frees its entry in the cycle after the completion, once the masks have been forwarded
  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      release_now[index] = (state_q[index] == MQ_DONE)
          && (!fill_q[index] || fill_release_i[index] || stale_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {MISS_QUEUE_DEPTH{MQ_FREE}};
      fill_q  <= '0;
    end else begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        if (release_now[index]) begin
          state_q[index] <= MQ_FREE;
          fill_q[index]  <= 1'b0;
        end
        if (completion && (completion_index == MQ_INDEX_W'(index))) begin
          state_q[index] <= MQ_DONE;
          fill_q[index]  <= (ptw_l2_walk_resp_i.result.status == WALK_LEAF) && !stale_i;
        end
        if (walk_taken && (walk_index == MQ_INDEX_W'(index))) begin
          state_q[index] <= MQ_WALK;
        end
        for (int lane = 0; lane < L2_LANES; lane++) begin
          if (lane_alloc[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
            state_q[index] <= MQ_WAIT;
          end
        end
      end
    end
  end

  // Entry payload: context on allocation, slots on allocation or merge
  logic [MISS_QUEUE_DEPTH-1:0][ITLB_SLOTS-1:0] itlb_next;
  logic [MISS_QUEUE_DEPTH-1:0][DTLB_SLOTS-1:0] dtlb_next;
  logic [MISS_QUEUE_DEPTH-1:0]                 slots_load;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      slots_load[index] = 1'b0;
      itlb_next[index]  = entry_q[index].itlb_slots;
      dtlb_next[index]  = entry_q[index].dtlb_slots;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (lane_alloc[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
          slots_load[index] = 1'b1;
          itlb_next[index] =
              itlb_bit(miss_req_i[lane].dtlb, miss_req_i[lane].slot[ITLB_SLOT_W-1:0]);
          dtlb_next[index] =
              dtlb_bit(miss_req_i[lane].dtlb, miss_req_i[lane].slot[DTLB_SLOT_W-1:0]);
        end
      end
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (miss_valid_i[lane] && lane_merge[lane][index]) begin
          slots_load[index] = 1'b1;
          itlb_next[index] = itlb_next[index] |
              itlb_bit(miss_req_i[lane].dtlb, miss_req_i[lane].slot[ITLB_SLOT_W-1:0]);
          dtlb_next[index] = dtlb_next[index] |
              dtlb_bit(miss_req_i[lane].dtlb, miss_req_i[lane].slot[DTLB_SLOT_W-1:0]);
        end
      end
      if (lane_alloc[0] && (lane_index[0] == MQ_INDEX_W'(index)) && miss_valid_i[1] && lanes_same) begin
        itlb_next[index] = itlb_next[index] |
            itlb_bit(miss_req_i[1].dtlb, miss_req_i[1].slot[ITLB_SLOT_W-1:0]);
        dtlb_next[index] = dtlb_next[index] |
            dtlb_bit(miss_req_i[1].dtlb, miss_req_i[1].slot[DTLB_SLOT_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        for (int lane = 0; lane < L2_LANES; lane++) begin
          if (lane_alloc[lane] && (lane_index[lane] == MQ_INDEX_W'(index))) begin
            entry_q[index].vpn <= miss_req_i[lane].vpn;
            entry_q[index].ctx <= miss_req_i[lane].ctx;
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

  // Completion forwarded with the masks as they stand after this cycle's merges
  logic                          forward_q;
  logic         [MQ_INDEX_W-1:0] forward_index_q;
  walk_result_t                  forward_result_q;
  logic                          freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q       <= 1'b0;
      forward_index_q <= '0;
      freed_q         <= 1'b0;
    end else begin
      forward_q <= completion;
      if (completion) begin
        forward_index_q <= completion_index;
      end
      freed_q <= (release_now != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (completion) begin
      forward_result_q <= ptw_l2_walk_resp_i.result;
    end
  end

  assign l2_tlb_walk_valid_o           = forward_q;
  assign l2_tlb_walk_resp_o.itlb_slots = entry_q[forward_index_q].itlb_slots;
  assign l2_tlb_walk_resp_o.dtlb_slots = entry_q[forward_index_q].dtlb_slots;
  assign l2_tlb_walk_resp_o.result     = forward_result_q;
  assign l2_tlb_queue_freed_o          = freed_q;

endmodule
