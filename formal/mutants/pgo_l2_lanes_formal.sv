// Proof harness for the L2 lookup lanes as the L1 TLBs see them
//
// A lane in its answer cycle carries the TLB bit and slot that it showed in its compare
// cycle, and a lane in its compare cycle carries a request that a channel register held in
// the cycle before. The arrays, the superpage array and the sweep are cut out, so both facts
// hold whatever they do.

module pgo_l2_lanes_formal
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                         clk_i,
    input logic       [L2_CHANNELS-1:0] tlb_l2_req_valid_i,
    input l2_req_t    [L2_CHANNELS-1:0] tlb_l2_req_i,
    input logic                         ptw_l2_walk_ready_i,
    input logic                         ptw_l2_walk_valid_i,
    input walk_resp_t                   ptw_l2_walk_resp_i,
    input logic                         epoch_bump_valid_i,
    input bump_t                        epoch_bump_i,
    input logic                         sdn_inval_valid_i,
    input inval_t                       sdn_inval_i
);

  // Reset in the first cycle only
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Design
  logic            [L2_CHANNELS-1:0] l2_tlb_req_ready_o;
  logic            [   L2_LANES-1:0] l2_tlb_compare_valid_o;
  l2_slot_t        [   L2_LANES-1:0] l2_tlb_compare_o;
  logic            [   L2_LANES-1:0] l2_tlb_lookup_valid_o;
  l2_lookup_resp_t [   L2_LANES-1:0] l2_tlb_lookup_resp_o;
  logic                              l2_tlb_announce_valid_o;
  l2_slots_t                         l2_tlb_announce_o;
  logic                              l2_tlb_walk_valid_o;
  l2_walk_resp_t                     l2_tlb_walk_resp_o;
  logic                              l2_tlb_wake_valid_o;
  l2_slot_t                          l2_tlb_wake_o;
  logic                              l2_ptw_walk_valid_o;
  walk_req_t                         l2_ptw_walk_req_o;
  logic                              l2_sdn_inval_ready_o;
  logic                              l2_sdn_inval_busy_o;

  pgo_l2tlb u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .tlb_l2_req_valid_i     (tlb_l2_req_valid_i),
      .l2_tlb_req_ready_o     (l2_tlb_req_ready_o),
      .tlb_l2_req_i           (tlb_l2_req_i),
      .l2_tlb_compare_valid_o (l2_tlb_compare_valid_o),
      .l2_tlb_compare_o       (l2_tlb_compare_o),
      .l2_tlb_lookup_valid_o  (l2_tlb_lookup_valid_o),
      .l2_tlb_lookup_resp_o   (l2_tlb_lookup_resp_o),
      .l2_tlb_announce_valid_o(l2_tlb_announce_valid_o),
      .l2_tlb_announce_o      (l2_tlb_announce_o),
      .l2_tlb_walk_valid_o    (l2_tlb_walk_valid_o),
      .l2_tlb_walk_resp_o     (l2_tlb_walk_resp_o),
      .l2_tlb_wake_valid_o    (l2_tlb_wake_valid_o),
      .l2_tlb_wake_o          (l2_tlb_wake_o),
      .l2_ptw_walk_valid_o    (l2_ptw_walk_valid_o),
      .ptw_l2_walk_ready_i    (ptw_l2_walk_ready_i),
      .l2_ptw_walk_req_o      (l2_ptw_walk_req_o),
      .ptw_l2_walk_valid_i    (ptw_l2_walk_valid_i),
      .ptw_l2_walk_resp_i     (ptw_l2_walk_resp_i),
      .epoch_bump_valid_i     (epoch_bump_valid_i),
      .epoch_bump_i           (epoch_bump_i),
      .sdn_inval_valid_i      (sdn_inval_valid_i),
      .sdn_inval_i            (sdn_inval_i),
      .l2_sdn_inval_ready_o   (l2_sdn_inval_ready_o),
      .l2_sdn_inval_busy_o    (l2_sdn_inval_busy_o),
      .l2_epoch_busy_o        ()
  );

  // Channel registers and compares of the last cycle
  logic     [L2_CHANNELS-1:0] held_q;
  l2_slot_t [L2_CHANNELS-1:0] held_slot_q;
  logic     [   L2_LANES-1:0] compared_q;
  l2_slot_t [   L2_LANES-1:0] compared_slot_q;

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      held_q[channel]           <= rst_ni && u_dut.channel_valid[channel];
      held_slot_q[channel].dtlb <= u_dut.channel_req[channel].dtlb;
      held_slot_q[channel].slot <= u_dut.channel_req[channel].slot;
    end
    compared_q      <= rst_ni ? l2_tlb_compare_valid_o : '0;
    compared_slot_q <= l2_tlb_compare_o;
  end

  logic [L2_LANES-1:0] lane_from_channel;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_from_channel[lane] = 1'b0;
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        if (held_q[channel] && (held_slot_q[channel] == l2_tlb_compare_o[lane])) begin
          lane_from_channel[lane] = 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : g_lane
    always_comb begin
      if (started_q && l2_tlb_compare_valid_o[lane]) begin
        lane_from_channel_register : assert (lane_from_channel[lane]);
      end
      if (started_q && l2_tlb_lookup_valid_o[lane]) begin
        lane_answers_compare :
        assert (compared_q[lane] && (compared_slot_q[lane].dtlb == l2_tlb_lookup_resp_o[lane].dtlb)
                && (compared_slot_q[lane].slot == l2_tlb_lookup_resp_o[lane].slot));
      end
    end
  end

endmodule
