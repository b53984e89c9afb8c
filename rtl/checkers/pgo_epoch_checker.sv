// Assertions on the epoch counters, the bump wait and the bump broadcast

module pgo_epoch_checker
  import pgo_pkg::*;
#(
    // Longest read latency of the memory, from the read address to the data
    parameter  int unsigned MEMORY_LATENCY  = 200,
    localparam int unsigned CHANNELS        = 3,
    // Eight checks sent again, each with a descriptor read and a word read through four
    // table-read slots, take at most six rounds of a read, one of them for the reads in flight
    // when the wait began, with 16 cycles of wake-up, replay, allocation and read-port
    // arbitration in each round. The results then reach the core within 32 cycles.
    localparam int unsigned DELIVERY        = 32,
    localparam int unsigned READ_ROUNDS     = 6,
    localparam int unsigned ROUND_CYCLES    = MEMORY_LATENCY + 16,
    localparam int unsigned BUMP_WAIT_LIMIT = READ_ROUNDS * ROUND_CYCLES + DELIVERY
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               sdn_epoch_bump_valid_i,
    input logic  [ENCLAVE_W-1:0]              sdn_epoch_bump_enclave_i,
    input logic                               epoch_sdn_bump_ready_o,
    input logic  [ ENCLAVES-1:0]              epoch_parked_o,
    input logic                               epoch_bump_valid_o,
    input bump_t                              epoch_bump_o,
    input logic                               epoch_tlb_accept_o,
    input logic                               epoch_regs_underflow_o,
    input logic  [ ENCLAVES-1:0][EPOCH_W-1:0] epoch_q,
    input logic  [ ENCLAVES-1:0][COUNT_W-1:0] current_q,
    input logic  [ ENCLAVES-1:0][COUNT_W-1:0] previous_q,
    input logic  [    COUNT_W:0]              total_q,
    input logic  [ CHANNELS-1:0]              token_dropped,

    // Counts from the response registers
    input logic       [CHANNELS-1:0] tlb_epoch_count_valid_i,
    input epoch_tag_t [CHANNELS-1:0] tlb_epoch_count_tag_i,
    input logic       [ENCLAVES-1:0] epoch_sdn_prev_zero_o,
    input logic       [ENCLAVES-1:0] bump_select_q,
    input logic       [ENCLAVES-1:0] bumped_select_q,

    // Bump wait
    input logic                 own_epoch_busy_i,
    input logic                 own_epoch_resent_i,
    input logic                 ptw_epoch_busy_i,
    input logic                 l2_epoch_busy_i,
    input logic [          1:0] tlb_epoch_busy_i,
    input logic                 epoch_hold_o,
    input logic                 wait_valid_q,
    input logic [ENCLAVE_W-1:0] wait_enclave_q,
    input logic [ ENCLAVES-1:0] parked_q,
    input logic                 bump_fire,
    input logic                 unpark,
    input logic [ENCLAVE_W-1:0] unpark_enclave
);

  localparam int unsigned SUM_W = COUNT_W + ENCLAVE_W + 2;

  localparam int unsigned WAIT_W = $clog2(BUMP_WAIT_LIMIT + 1);

  logic [SUM_W-1:0] counter_sum;
  logic             busy_any;

  assign busy_any = own_epoch_busy_i || own_epoch_resent_i || ptw_epoch_busy_i || l2_epoch_busy_i
                    || (|tlb_epoch_busy_i);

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

  // A bump into epoch 0 or 128 takes effect only with an empty previous counter, and only a
  // bump into one of those epochs parks
  wrap_bump_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_o && (epoch_q[epoch_bump_o.enclave][EPOCH_W-2:0] == '1)
      |-> previous_q[epoch_bump_o.enclave] == '0);

  unpark_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unpark |-> parked_q[unpark_enclave] && (previous_q[unpark_enclave] == '0));

  parked_never_broadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_o |-> !parked_q[epoch_bump_o.enclave]);

  always_comb begin
    for (int e = 0; e < ENCLAVES; e++) begin
      if (rst_ni && parked_q[e]) begin
        parked_epoch : assert (epoch_q[e][EPOCH_W-2:0] == '1);
      end
    end
  end

  // Bumps taken at the port and not yet fired. Each one is in the wait stage or parked, and
  // a bump taken for an enclave that has one merges into it.
  logic                request_taken;
  logic [ENCLAVES-1:0] taken_q;
  logic [ENCLAVES-1:0] taken_now;
  logic [ENCLAVES-1:0] fired_now;
  logic [ENCLAVES-1:0] parked_expected;

  assign request_taken = sdn_epoch_bump_valid_i && epoch_sdn_bump_ready_o;

  always_comb begin
    for (int e = 0; e < ENCLAVES; e++) begin
      taken_now[e] = request_taken && (sdn_epoch_bump_enclave_i == ENCLAVE_W'(e));
      fired_now[e] = bump_fire && (wait_enclave_q == ENCLAVE_W'(e));
      parked_expected[e] = taken_q[e] && !(wait_valid_q && (wait_enclave_q == ENCLAVE_W'(e)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= (taken_q & ~fired_now) | (taken_now & ~taken_q);
    end
  end

  parked_exactly :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_parked_o == parked_expected);

  // A new bump into epoch 0 or 128 with old accesses outstanding parks
  parked_at_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_taken && !taken_q[sdn_epoch_bump_enclave_i]
      && (epoch_q[sdn_epoch_bump_enclave_i][EPOCH_W-2:0] == '1)
      && (previous_q[sdn_epoch_bump_enclave_i] != '0)
      |=> epoch_parked_o[$past(
      sdn_epoch_bump_enclave_i
  )]);

  // A bump takes effect in the cycle after it fires, and fires only from the wait stage
  // with the hold up and nothing busy, so every check was answered before it
  broadcast_after_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bump_fire |=> epoch_bump_valid_o && (epoch_bump_o.enclave == $past(
      wait_enclave_q
  )));

  broadcast_only_when_fired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_bump_valid_o |-> $past(bump_fire));

  broadcast_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_bump_valid_o |-> $past(
      epoch_hold_o
  ) && $past(
      !busy_any
  ));

  hold_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid_q |-> epoch_hold_o);

  // The wait is bounded
  logic [WAIT_W-1:0] wait_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q <= '0;
    end else if (!wait_valid_q || bump_fire) begin
      wait_cycles_q <= '0;
    end else if (wait_cycles_q != WAIT_W'(BUMP_WAIT_LIMIT)) begin
      wait_cycles_q <= wait_cycles_q + WAIT_W'(1);
    end
  end

  bump_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cycles_q < WAIT_W'(BUMP_WAIT_LIMIT));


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

  // A previous counter rises only in its enclave's bump cycle, or in the cycle after it by the
  // count of a response loaded in the bump cycle. A count names an old epoch only in that
  // cycle, and the enclave does not read as drained while it does.
  logic                             past_valid_q;
  logic [ENCLAVES-1:0]              count_old;
  logic [ENCLAVES-1:0]              count_old_last_q;
  logic [ENCLAVES-1:0]              bump_last_q;
  logic [ENCLAVES-1:0][COUNT_W-1:0] previous_last_q;

  always_comb begin
    count_old = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (tlb_epoch_count_valid_i[c]
          && (tlb_epoch_count_tag_i[c].epoch != epoch_q[tlb_epoch_count_tag_i[c].enclave])) begin
        count_old[tlb_epoch_count_tag_i[c].enclave] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q     <= 1'b0;
      count_old_last_q <= '0;
      bump_last_q      <= '0;
      previous_last_q  <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      count_old_last_q <= count_old;
      bump_last_q      <= bump_select_q;
      previous_last_q  <= previous_q;
    end
  end

  for (genvar e = 0; e < ENCLAVES; e++) begin : g_previous
    previous_rises_at_bump :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && (previous_q[e] > previous_last_q[e])
      |-> bump_last_q[e] || count_old_last_q[e]);

    old_count_after_bump :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_old[e] |-> bumped_select_q[e]);

    old_count_not_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_old[e] |-> !epoch_sdn_prev_zero_o[e]);
  end

  accept_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_tlb_accept_o |-> total_q < (COUNT_W + 1)'(OUTSTANDING_LIMIT));

endmodule

bind pgo_epoch pgo_epoch_checker u_epoch_checker (.*);
