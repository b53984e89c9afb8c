// Assertions across units at the top: the bump wait against the checks sent again, and the
// TLBs' epoch copies against the epoch unit

module pgo_top_checker
  import pgo_pkg::*;
#(
    // Cycles for the checker's pipeline and the results already checked to reach the core
    parameter int unsigned DELIVERY = 32
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             epoch_hold_i,
    input logic                             epoch_bump_valid_i,
    input logic                             own_epoch_resent_i,
    input logic [ENCLAVES-1:0][EPOCH_W-1:0] epoch_q,
    input logic [ENCLAVES-1:0][EPOCH_W-1:0] itlb_epoch_copy_q,
    input logic [ENCLAVES-1:0][EPOCH_W-1:0] dtlb_epoch_copy_q
);

  localparam int unsigned QUIET_W = $clog2(DELIVERY + 1);

  // The hold stays up while a bump waits. Bumps queued back to back keep it up, but each
  // is broadcast in turn, so a hold that sees no broadcast for longer than the delivery term
  // with no check sent again in progress is a wait on something else, such as memory.
  logic [QUIET_W-1:0] quiet_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_cycles_q <= '0;
    end else if (!epoch_hold_i || epoch_bump_valid_i || own_epoch_resent_i) begin
      quiet_cycles_q <= '0;
    end else if (quiet_cycles_q != QUIET_W'(DELIVERY)) begin
      quiet_cycles_q <= quiet_cycles_q + QUIET_W'(1);
    end
  end

  bump_wait_without_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_cycles_q < QUIET_W'(DELIVERY));

  // Each TLB tags its responses from its own copy of the epochs
  itlb_epoch_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itlb_epoch_copy_q == epoch_q);

  dtlb_epoch_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_epoch_copy_q == epoch_q);

endmodule

bind pgo_top pgo_top_checker u_top_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .epoch_hold_i      (epoch_hold),
    .epoch_bump_valid_i(epoch_bump_valid),
    .own_epoch_resent_i(own_epoch_resent),
    .epoch_q           (u_epoch.epoch_q),
    .itlb_epoch_copy_q (u_itlb.u_tlb.epoch_copy_q),
    .dtlb_epoch_copy_q (u_dtlb.u_tlb.epoch_copy_q)
);
