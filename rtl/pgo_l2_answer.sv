// Answer stage of the second-level TLB, laid out with the miss queue. It registers each lane
// at the end of its compare cycle, and in the answer cycle decides from those registers, the
// two registered outcomes and that cycle's bump or invalidation whether the lookup hit, is
// stale, joins a walk, takes a miss-queue entry or is refused.

module pgo_l2_answer
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Lanes in their compare cycle
    input  logic          [        L2_LANES-1:0] lane_valid_i,
    input  l2_req_t       [        L2_LANES-1:0] lane_req_i,
    input  logic          [        L2_LANES-1:0] lane_stale_i,
    // Registered outcomes in the answer cycle
    input  logic          [        L2_LANES-1:0] super_hit_i,
    input  logic          [        L2_LANES-1:0] sram_hit_i,
    // Answers
    output logic          [        L2_LANES-1:0] answer_valid_o,
    output l2_slot_t      [        L2_LANES-1:0] answer_slot_o,
    output l2_status_e    [        L2_LANES-1:0] answer_status_o,
    // Walkers
    output logic                                 l2_ptw_walk_valid_o,
    input  logic                                 ptw_l2_walk_ready_i,
    output walk_req_t                            l2_ptw_walk_req_o,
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
    // Bumps and invalidations
    input  logic                                 epoch_bump_valid_i,
    input  logic                                 sdn_inval_valid_i,
    input  logic                                 inval_ready_i,
    input  inval_t                               sdn_inval_i,
    // Fills
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_sram_o,
    output logic          [MISS_QUEUE_DEPTH-1:0] fill_super_o,
    output tlb_entry_t    [MISS_QUEUE_DEPTH-1:0] fill_entry_o,
    input  logic          [MISS_QUEUE_DEPTH-1:0] fill_release_i
);

  logic inval_taken;
  logic stale;

  assign inval_taken = sdn_inval_valid_i && inval_ready_i;
  assign stale       = epoch_bump_valid_i || inval_taken;

  // A bump, or an invalidation that covers the lookup's context, makes a lookup stale
  function automatic logic lookup_stale(xlate_ctx_t ctx);
    return epoch_bump_valid_i || (inval_taken && inval_covers_ctx(ctx, sdn_inval_i));
  endfunction

  // Answer-cycle copies of the lanes, with the stale marks of the address and compare cycles
  logic    [L2_LANES-1:0] valid_q;
  logic    [L2_LANES-1:0] stale_q;
  l2_req_t [L2_LANES-1:0] req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stale_q <= '0;
    end else begin
      valid_q <= lane_valid_i;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        stale_q[lane] <= lane_stale_i[lane] || lookup_stale(lane_req_i[lane].ctx);
      end
    end
  end

  // Lane payload is qualified by valid_q
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_valid_i[lane]) begin
        req_q[lane] <= lane_req_i[lane];
      end
    end
  end

  // Answer cycle: a stale lookup takes nothing, a miss is decided by the miss queue
  logic       [L2_LANES-1:0] answer_stale;
  logic       [L2_LANES-1:0] answer_hit;
  logic       [L2_LANES-1:0] miss_valid;
  l2_status_e [L2_LANES-1:0] miss_status;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      answer_stale[lane]       = stale_q[lane] || lookup_stale(req_q[lane].ctx);
      answer_hit[lane]         = super_hit_i[lane] || sram_hit_i[lane];
      miss_valid[lane]         = valid_q[lane] && !answer_hit[lane] && !answer_stale[lane];

      answer_valid_o[lane]     = valid_q[lane];
      answer_slot_o[lane].dtlb = req_q[lane].dtlb;
      answer_slot_o[lane].slot = req_q[lane].slot;
      if (answer_stale[lane]) begin
        answer_status_o[lane] = L2_STALE;
      end else if (answer_hit[lane]) begin
        answer_status_o[lane] = L2_HIT;
      end else begin
        answer_status_o[lane] = miss_status[lane];
      end
    end
  end

  pgo_l2_missq u_missq (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lookup_valid_i         (valid_q),
      .lookup_req_i           (req_q),
      .miss_valid_i           (miss_valid),
      .miss_status_o          (miss_status),
      .l2_ptw_walk_valid_o    (l2_ptw_walk_valid_o),
      .ptw_l2_walk_ready_i    (ptw_l2_walk_ready_i),
      .l2_ptw_walk_req_o      (l2_ptw_walk_req_o),
      .ptw_l2_walk_valid_i    (ptw_l2_walk_valid_i),
      .ptw_l2_walk_resp_i     (ptw_l2_walk_resp_i),
      .l2_tlb_announce_valid_o(l2_tlb_announce_valid_o),
      .l2_tlb_announce_o      (l2_tlb_announce_o),
      .l2_tlb_walk_valid_o    (l2_tlb_walk_valid_o),
      .l2_tlb_walk_resp_o     (l2_tlb_walk_resp_o),
      .l2_tlb_wake_valid_o    (l2_tlb_wake_valid_o),
      .l2_tlb_wake_o          (l2_tlb_wake_o),
      .l2_epoch_busy_o        (l2_epoch_busy_o),
      .stale_i                (stale),
      .fill_sram_o            (fill_sram_o),
      .fill_super_o           (fill_super_o),
      .fill_entry_o           (fill_entry_o),
      .fill_release_i         (fill_release_i)
  );

endmodule
