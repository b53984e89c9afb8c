// Epoch-unit properties of the epoch proof, against a count of outstanding accesses by tag

module pgo_epoch_props
  import pgo_pkg::*;
#(
    localparam int unsigned CHANNELS = 3,
    // Cycles that a waiting or parked bump may stay pending once nothing is busy and its
    // previous counter is empty, as proved by the epoch proof
    localparam int unsigned PENDING_BOUND = 6
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic       [CHANNELS-1:0]              tlb_epoch_count_valid_i,
    input epoch_tag_t [CHANNELS-1:0]              tlb_epoch_count_tag_i,
    input logic       [CHANNELS-1:0]              core_retire_valid_i,
    input epoch_tag_t [CHANNELS-1:0]              core_retire_tag_i,
    input logic       [ENCLAVES-1:0]              epoch_sdn_prev_zero_o,
    input logic                                   epoch_bump_valid_o,
    input bump_t                                  epoch_bump_o,
    input logic       [ENCLAVES-1:0][EPOCH_W-1:0] epoch_q,
    input logic       [ENCLAVES-1:0][COUNT_W-1:0] current_q,
    input logic       [ENCLAVES-1:0][COUNT_W-1:0] previous_q,
    input logic       [   COUNT_W:0]              total_q,
    input logic       [CHANNELS-1:0]              retire_valid_q,
    input logic       [CHANNELS-1:0]              token_dropped,
    input logic       [ENCLAVES-1:0]              wait_select_q,
    input logic       [ENCLAVES-1:0]              parked_q,
    input logic                                   own_epoch_busy_i,
    input logic                                   own_epoch_resent_i,
    input logic                                   ptw_epoch_busy_i,
    input logic                                   l2_epoch_busy_i,
    input logic       [         1:0]              tlb_epoch_busy_i
);

  localparam int unsigned SUM_W = COUNT_W + ENCLAVE_W + 2;
  localparam int unsigned AGE_W = $clog2(PENDING_BOUND + 1);

  // Counts less applied tokens
  logic [SUM_W-1:0] balance_q;
  logic [SUM_W-1:0] counter_sum;

  always_comb begin
    counter_sum = '0;
    for (int e = 0; e < ENCLAVES; e++) begin
      counter_sum = counter_sum + SUM_W'(current_q[e]) + SUM_W'(previous_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + SUM_W'($countones(tlb_epoch_count_valid_i)) -
          SUM_W'($countones(retire_valid_q & ~token_dropped));
    end
  end

  balance_is_counters :
  assert property (@(posedge clk_i) disable iff (!rst_ni) balance_q == counter_sum);

  balance_is_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) balance_q == SUM_W'(total_q));

  // Outstanding accesses of each enclave whose tag is the current epoch (fresh) and those
  // whose tag is older. A token ends its access when it arrives, and a bump makes the fresh
  // ones old at the end of its broadcast cycle. A token of the current epoch with no fresh
  // access outstanding means that an old tag has come round to the current epoch.
  logic [ENCLAVES-1:0][COUNT_W-1:0] fresh_q;
  logic [ENCLAVES-1:0][COUNT_W-1:0] old_q;

  for (genvar e = 0; e < ENCLAVES; e++) begin : g_count
    localparam logic [ENCLAVE_W-1:0] ID = ENCLAVE_W'(e);

    logic [CHANNELS-1:0] capture_fresh;
    logic [CHANNELS-1:0] capture_old;
    logic [CHANNELS-1:0] token_fresh;
    logic [CHANNELS-1:0] token_old;
    logic [ COUNT_W-1:0] fresh_d;
    logic [ COUNT_W-1:0] old_d;
    logic                bumped;

    always_comb begin
      for (int c = 0; c < CHANNELS; c++) begin
        capture_fresh[c] = tlb_epoch_count_valid_i[c] && (tlb_epoch_count_tag_i[c].enclave == ID)
                           && (tlb_epoch_count_tag_i[c].epoch == epoch_q[e]);
        capture_old[c] = tlb_epoch_count_valid_i[c] && (tlb_epoch_count_tag_i[c].enclave == ID)
                         && (tlb_epoch_count_tag_i[c].epoch != epoch_q[e]);
        token_fresh[c] = core_retire_valid_i[c] && (core_retire_tag_i[c].enclave == ID)
                         && (core_retire_tag_i[c].epoch == epoch_q[e]);
        token_old[c] = core_retire_valid_i[c] && (core_retire_tag_i[c].enclave == ID)
                       && (core_retire_tag_i[c].epoch != epoch_q[e]);
      end
    end

    assign bumped = epoch_bump_valid_o && (epoch_bump_o.enclave == ID);
    // A token beyond the count is left out, as the unit drops it, so that the counts stay
    // usable after a test drives a bogus token with these assertions switched off
    always_comb begin
      fresh_d = fresh_q[e] + COUNT_W'($countones(capture_fresh));
      old_d   = old_q[e] + COUNT_W'($countones(capture_old));
      if (COUNT_W'($countones(token_fresh)) <= fresh_d) begin
        fresh_d = fresh_d - COUNT_W'($countones(token_fresh));
      end
      if (COUNT_W'($countones(token_old)) <= old_d) begin
        old_d = old_d - COUNT_W'($countones(token_old));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q[e] <= '0;
        old_q[e]   <= '0;
      end else if (bumped) begin
        fresh_q[e] <= '0;
        old_q[e]   <= old_d + fresh_d;
      end else begin
        fresh_q[e] <= fresh_d;
        old_q[e]   <= old_d;
      end
    end

    no_alias :
    assert property (@(posedge clk_i) disable iff (!rst_ni) COUNT_W'($countones(
        token_fresh
    )) <= fresh_q[e] + COUNT_W'($countones(
        capture_fresh
    )));

    no_old_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) COUNT_W'($countones(
        token_old
    )) <= old_q[e] + COUNT_W'($countones(
        capture_old
    )));
  end

  // Waiting or parked bumps
  logic busy_any;

  assign busy_any = own_epoch_busy_i || own_epoch_resent_i || ptw_epoch_busy_i || l2_epoch_busy_i
                    || (|tlb_epoch_busy_i);

  for (genvar e = 0; e < ENCLAVES; e++) begin : g_enclave
    logic             pending;
    logic [AGE_W-1:0] age_q;

    assign pending = wait_select_q[e] || parked_q[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (!pending || busy_any || (previous_q[e] != '0)) begin
        age_q <= '0;
      end else if (age_q != AGE_W'(PENDING_BOUND)) begin
        age_q <= age_q + 1'b1;
      end
    end

    // Drained only with no old access outstanding, counted or being counted, and no bump
    // pending
    drained_no_old :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_sdn_prev_zero_o[e] |-> (old_q[e] == '0) && !pending
                                   && !(|g_count[e].capture_old));

    pending_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) age_q < AGE_W'(PENDING_BOUND));
  end

endmodule

bind pgo_epoch pgo_epoch_props u_epoch_props (.*);
