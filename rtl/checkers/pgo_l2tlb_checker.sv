// Assertions of the second-level TLB, bound into every pgo_l2tlb

module pgo_l2tlb_checker
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    // Walk handshake and completions
    input logic                                                 l2_ptw_walk_valid_o,
    input logic                                                 ptw_l2_walk_ready_i,
    input walk_req_t                                            l2_ptw_walk_req_o,
    input logic                                                 ptw_l2_walk_valid_i,
    input logic            [      MQ_INDEX_W-1:0]               ptw_l2_walk_index,
    input logic                                                 l2_tlb_walk_valid_o,
    // Lookups
    input logic            [     L2_CHANNELS-1:0]               tlb_l2_req_valid_i,
    input logic            [     L2_CHANNELS-1:0]               l2_tlb_req_ready_o,
    input l2_req_t         [     L2_CHANNELS-1:0]               tlb_l2_req_i,
    input logic            [        L2_LANES-1:0]               l2_tlb_lookup_valid_o,
    input l2_lookup_resp_t [        L2_LANES-1:0]               l2_tlb_lookup_resp_o,
    input logic            [        L2_LANES-1:0]               super_hit,
    input tlb_entry_t      [        L2_LANES-1:0]               super_lane_entry,
    input logic            [        L2_LANES-1:0]               lane_valid,
    input l2_req_t         [        L2_LANES-1:0]               lane_req,
    input logic            [        L2_LANES-1:0]               miss_valid,
    input logic                                                 stale,
    // Invalidations
    input logic                                                 l2_sdn_inval_ready_o,
    input logic                                                 l2_sdn_inval_busy_o,
    input logic                                                 block_valid,
    input inval_t                                               block_inval,
    // Miss queue state
    input mq_state_e       [MISS_QUEUE_DEPTH-1:0]               mq_state,
    input mq_entry_t       [MISS_QUEUE_DEPTH-1:0]               mq_entry,
    // RAM ports and arrays
    input logic            [        L2_PORTS-1:0]               array_enable,
    input logic            [        L2_PORTS-1:0]               array_write,
    input logic            [        L2_PORTS-1:0][L2_SET_W-1:0] array_set,
    input logic            [        L2_PORTS-1:0][L2_WAY_W-1:0] array_way,
    input tlb_entry_t      [        L2_PORTS-1:0]               array_entry,
    input logic            [         L2_SETS-1:0][ L2_WAYS-1:0] array_valid,
    input logic            [L2_SUPER_ENTRIES-1:0]               super_valid,
    input tlb_entry_t      [L2_SUPER_ENTRIES-1:0]               super_entry
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Walk request handshake
  walk_request_stable :
  assert property (l2_ptw_walk_valid_o && !ptw_l2_walk_ready_i |=> l2_ptw_walk_valid_o && $stable(
      l2_ptw_walk_req_o
  ));

  walk_request_waiting :
  assert property (l2_ptw_walk_valid_o |-> (mq_state[l2_ptw_walk_req_o.index] == MQ_WAIT));

  // One completion per walk: only an entry that is walking completes, and it then leaves that state
  walk_completion_walking :
  assert property (ptw_l2_walk_valid_i |-> (mq_state[ptw_l2_walk_index] == MQ_WALK));

  walk_completion_forwarded :
  assert property (ptw_l2_walk_valid_i |=> l2_tlb_walk_valid_o);

  // Each waiting slot is held by exactly one queued or walking entry
  logic [ITLB_SLOTS-1:0] itlb_twice;
  logic [DTLB_SLOTS-1:0] dtlb_twice;

  always_comb begin
    logic [ITLB_SLOTS-1:0] itlb_seen;
    logic [DTLB_SLOTS-1:0] dtlb_seen;
    itlb_seen  = '0;
    dtlb_seen  = '0;
    itlb_twice = '0;
    dtlb_twice = '0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      if ((mq_state[index] == MQ_WAIT) || (mq_state[index] == MQ_WALK)) begin
        itlb_twice = itlb_twice | (itlb_seen & mq_entry[index].itlb_slots);
        dtlb_twice = dtlb_twice | (dtlb_seen & mq_entry[index].dtlb_slots);
        itlb_seen  = itlb_seen | mq_entry[index].itlb_slots;
        dtlb_seen  = dtlb_seen | mq_entry[index].dtlb_slots;
      end
    end
  end

  slot_in_one_entry :
  assert property ((itlb_twice == '0) && (dtlb_twice == '0));

  // Lanes: every lookup granted in one cycle is answered in the next by exactly one lane, which
  // carries the granted channel's TLB and slot, and a lane's status is never the unused code.
  // The L1 miss path relies on both.
  logic [L2_CHANNELS-1:0]                granted_q;
  logic [L2_CHANNELS-1:0]                granted_dtlb_q;
  logic [L2_CHANNELS-1:0][L1_SLOT_W-1:0] granted_slot_q;
  logic [   L2_LANES-1:0]                lane_from_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      granted_q <= tlb_l2_req_valid_i & l2_tlb_req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      granted_dtlb_q[channel] <= tlb_l2_req_i[channel].dtlb;
      granted_slot_q[channel] <= tlb_l2_req_i[channel].slot;
    end
  end

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_from_grant[lane] = 1'b0;
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        if (granted_q[channel] && (granted_dtlb_q[channel] == l2_tlb_lookup_resp_o[lane].dtlb)
            && (granted_slot_q[channel] == l2_tlb_lookup_resp_o[lane].slot)) begin
          lane_from_grant[lane] = 1'b1;
        end
      end
    end
  end

  lane_per_grant :
  assert property ($countones(l2_tlb_lookup_valid_o) == $countones(granted_q));

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_lane_answer
    lane_answers_grant :
    assert property (l2_tlb_lookup_valid_o[lane] |-> lane_from_grant[lane]);

    lane_status_known :
    assert property (l2_tlb_lookup_valid_o[lane]
                     |-> (l2_tlb_lookup_resp_o[lane].status != l2_status_e'(2'd3)));
  end

  // Nothing joins the queue in a cycle with a bump or a taken invalidation
  no_stale_enqueue :
  assert property (stale |-> (miss_valid == '0));

  // Invalidation handshake
  inval_busy_not_ready :
  assert property (l2_sdn_inval_busy_o |-> !l2_sdn_inval_ready_o);

  // A running probe or sweep never lets an SRAM entry that it covers hit
  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_lane
    sweep_covered_no_hit :
    assert property (
      l2_tlb_lookup_valid_o[lane] && (l2_tlb_lookup_resp_o[lane].status == L2_HIT)
      && block_valid && !super_hit[lane]
      |-> !inval_match(
        l2_tlb_lookup_resp_o[lane].entry, block_inval
    ));
  end

  // A write never meets an access to its set on the other port
  ram_port_conflict :
  assert property (
    !(array_enable[0] && array_enable[1] && (array_write[0] || array_write[1])
      && (array_set[0] == array_set[1])));

  // Shadow of the SRAM entries for the duplicate check. The array sets its valid
  // bits one cycle after the RAM write, so the check runs two cycles after it.
  tlb_entry_t [ L2_SETS-1:0][L2_WAYS-1:0] shadow_q;
  logic                                   written_q;
  logic       [L2_SET_W-1:0]              written_set_q;
  logic                                   settled_q;
  logic       [L2_SET_W-1:0]              settled_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= 1'b0;
      written_set_q <= '0;
      settled_q     <= 1'b0;
      settled_set_q <= '0;
    end else begin
      written_q     <= 1'b0;
      settled_q     <= written_q;
      settled_set_q <= written_set_q;
      for (int port = 0; port < L2_PORTS; port++) begin
        if (array_enable[port] && array_write[port]) begin
          shadow_q[array_set[port]][array_way[port]] <= array_entry[port];
          written_q                                  <= 1'b1;
          written_set_q                              <= array_set[port];
        end
      end
    end
  end

  logic set_duplicate;

  always_comb begin
    set_duplicate = 1'b0;
    for (int first = 0; first < L2_WAYS; first++) begin
      for (int second = first + 1; second < L2_WAYS; second++) begin
        if (array_valid[settled_set_q][first] && array_valid[settled_set_q][second]
            && same_page_context(
                shadow_q[settled_set_q][first], shadow_q[settled_set_q][second]
            )) begin
          set_duplicate = 1'b1;
        end
      end
    end
  end

  sram_no_duplicate :
  assert property (settled_q |-> !set_duplicate);

  // Superpage array: no two valid entries with one page and context
  logic super_duplicate;

  always_comb begin
    super_duplicate = 1'b0;
    for (int first = 0; first < L2_SUPER_ENTRIES; first++) begin
      for (int second = first + 1; second < L2_SUPER_ENTRIES; second++) begin
        if (super_valid[first] && super_valid[second] && same_page_context(
                super_entry[first], super_entry[second]
            )) begin
          super_duplicate = 1'b1;
        end
      end
    end
  end

  super_no_duplicate :
  assert property (!super_duplicate);

  // Superpage search: the match registered in the grant cycle gives the same answer
  // as a search of the array as it stands in the compare cycle
  logic       [L2_LANES-1:0] super_expect_hit;
  tlb_entry_t [L2_LANES-1:0] super_expect_entry;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      super_expect_hit[lane]   = 1'b0;
      super_expect_entry[lane] = '0;
      for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
        if (super_valid[index] && entry_match(
                super_entry[index], lane_req[lane].vpn, lane_req[lane].ctx
            )) begin
          super_expect_hit[lane]   = lane_valid[lane] && !lane_req[lane].force_walk;
          super_expect_entry[lane] = super_entry[index];
        end
      end
    end
  end

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : g_super_search
    super_search_hit :
    assert property (super_hit[lane] == super_expect_hit[lane]);

    super_search_entry :
    assert property (super_expect_hit[lane] |-> (super_lane_entry[lane] == super_expect_entry[lane]));
  end

endmodule

bind pgo_l2tlb pgo_l2tlb_checker u_pgo_l2tlb_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .l2_ptw_walk_valid_o  (l2_ptw_walk_valid_o),
    .ptw_l2_walk_ready_i  (ptw_l2_walk_ready_i),
    .l2_ptw_walk_req_o    (l2_ptw_walk_req_o),
    .ptw_l2_walk_valid_i  (ptw_l2_walk_valid_i),
    .ptw_l2_walk_index    (ptw_l2_walk_resp_i.index),
    .l2_tlb_walk_valid_o  (l2_tlb_walk_valid_o),
    .tlb_l2_req_valid_i   (tlb_l2_req_valid_i),
    .l2_tlb_req_ready_o   (l2_tlb_req_ready_o),
    .tlb_l2_req_i         (tlb_l2_req_i),
    .l2_tlb_lookup_valid_o(l2_tlb_lookup_valid_o),
    .l2_tlb_lookup_resp_o (l2_tlb_lookup_resp_o),
    .super_hit            (super_hit),
    .super_lane_entry     (super_entry),
    .lane_valid           (lane_valid_q),
    .lane_req             (lane_req_q),
    .miss_valid           (miss_valid),
    .stale                (stale),
    .l2_sdn_inval_ready_o (l2_sdn_inval_ready_o),
    .l2_sdn_inval_busy_o  (l2_sdn_inval_busy_o),
    .block_valid          (block_valid),
    .block_inval          (block_inval),
    .mq_state             (u_missq.state_q),
    .mq_entry             (u_missq.entry_q),
    .array_enable         (array_enable),
    .array_write          (array_write),
    .array_set            (array_set),
    .array_way            (array_way),
    .array_entry          (array_entry),
    .array_valid          (u_array.valid_q),
    .super_valid          (u_super.valid_q),
    .super_entry          (u_super.entry_q)
);
