// Assertions on the epoch counters and the bump broadcast

module pgo_epoch_checker
  import pgo_pkg::*;
#(
    localparam int unsigned CHANNELS = 3
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               sdn_epoch_bump_valid_i,
    input logic  [ENCLAVE_W-1:0]              sdn_epoch_bump_enclave_i,
    input logic                               epoch_sdn_bump_ready_o,
    input logic                               epoch_bump_valid_o,
    input bump_t                              epoch_bump_o,
    input logic                               epoch_tlb_accept_o,
    input logic                               epoch_regs_underflow_o,
    input logic  [ ENCLAVES-1:0][EPOCH_W-1:0] epoch_q,
    input logic  [ ENCLAVES-1:0][COUNT_W-1:0] current_q,
    input logic  [ ENCLAVES-1:0][COUNT_W-1:0] previous_q,
    input logic  [    COUNT_W:0]              total_q,
    input logic  [ CHANNELS-1:0]              token_dropped
);

  localparam int unsigned SUM_W = COUNT_W + ENCLAVE_W + 2;

  logic             bump_taken;
  logic [SUM_W-1:0] counter_sum;

  assign bump_taken = sdn_epoch_bump_valid_i && epoch_sdn_bump_ready_o;

  // Broadcast of the previous cycle and the epoch it started from
  logic                 broadcast_seen_q;
  logic [ENCLAVE_W-1:0] broadcast_enclave_q;
  logic [  EPOCH_W-1:0] broadcast_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_seen_q    <= 1'b0;
      broadcast_enclave_q <= '0;
      broadcast_epoch_q   <= '0;
    end else begin
      broadcast_seen_q <= epoch_bump_valid_o;
      if (epoch_bump_valid_o) begin
        broadcast_enclave_q <= epoch_bump_o.enclave;
        broadcast_epoch_q   <= epoch_q[epoch_bump_o.enclave];
      end
    end
  end

  always_comb begin
    counter_sum = '0;
    for (int e = 0; e < ENCLAVES; e++) begin
      counter_sum = counter_sum + SUM_W'(current_q[e]) + SUM_W'(previous_q[e]);
    end
  end

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !epoch_sdn_bump_ready_o && !epoch_bump_valid_o && !epoch_regs_underflow_o);

  // Bump request from the ring node
  bump_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_epoch_bump_valid_i && !epoch_sdn_bump_ready_o |=> sdn_epoch_bump_valid_i && $stable(
      sdn_epoch_bump_enclave_i
  ));

  // A bump into epoch 0 or 128 is taken only with an empty previous counter
  wrap_bump_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bump_taken && (epoch_q[sdn_epoch_bump_enclave_i][EPOCH_W-2:0] == '1)
      |-> previous_q[sdn_epoch_bump_enclave_i] == '0);

  // Exactly one broadcast for each taken bump, in the next cycle
  broadcast_after_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bump_taken |=> epoch_bump_valid_o && (epoch_bump_o.enclave == $past(
      sdn_epoch_bump_enclave_i
  )));

  broadcast_only_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_bump_valid_o |-> $past(bump_taken));

  broadcast_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_o |=> !epoch_bump_valid_o);

  epoch_steps_at_broadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    broadcast_seen_q |-> epoch_q[broadcast_enclave_q] == broadcast_epoch_q + EPOCH_W'(1));

  // Counters
  no_token_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_dropped == '0);

  underflow_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (token_dropped != '0) |=> epoch_regs_underflow_o);

  underflow_only_on_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_regs_underflow_o |-> $past(
      token_dropped != '0
  ));

  total_matches_counters :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SUM_W'(total_q) == counter_sum);

  total_within_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_sum <= SUM_W'(2 ** COUNT_W - 1));

  accept_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_tlb_accept_o |-> total_q < (COUNT_W + 1)'(OUTSTANDING_LIMIT));

endmodule

bind pgo_epoch pgo_epoch_checker u_epoch_checker (.*);
