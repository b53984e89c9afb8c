// Epochs of the 64 enclaves and their counters of accesses outstanding under the current
// and the previous epoch. A bump from the ring node first waits in a one-entry stage, which
// holds ownership checks in their first pass, until the results already checked have reached
// the core and no check sent again is in progress. It is then broadcast from a register, and
// the epoch, both counters and the TLBs' epoch copies change at the end of the broadcast cycle.
// A bump into epoch 0 or 128 with old accesses outstanding is parked per enclave instead, and
// enters the wait once they retire. Responses are counted from the TLBs' response registers.

module pgo_epoch
  import pgo_pkg::*;
#(
    localparam int unsigned CHANNELS = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Bump requests, and per enclave whether no bump is pending and the previous counter is empty
    input  logic                            sdn_epoch_bump_valid_i,
    input  logic            [ENCLAVE_W-1:0] sdn_epoch_bump_enclave_i,
    output logic                            epoch_sdn_bump_ready_o,
    output logic            [ ENCLAVES-1:0] epoch_sdn_prev_zero_o,
    output logic            [ ENCLAVES-1:0] epoch_parked_o,
    // Bump broadcast to the arrays
    output logic                            epoch_bump_valid_o,
    output bump_t                           epoch_bump_o,
    // Fetch, load and store responses to count, from the response registers
    input  logic            [ CHANNELS-1:0] tlb_epoch_count_valid_i,
    input  epoch_tag_t      [ CHANNELS-1:0] tlb_epoch_count_tag_i,
    output logic                            epoch_tlb_accept_o,
    // Retire tokens
    input  logic            [ CHANNELS-1:0] core_retire_valid_i,
    input  epoch_tag_t      [ CHANNELS-1:0] core_retire_tag_i,
    // Register read-back
    input  logic            [ENCLAVE_W-1:0] regs_epoch_enclave_i,
    output epoch_readback_t                 epoch_regs_readback_o,
    output logic                            epoch_regs_underflow_o,
    // Bump wait: checked results on their way to the core, and checks sent again
    input  logic                            own_epoch_busy_i,
    input  logic                            own_epoch_resent_i,
    input  logic                            ptw_epoch_busy_i,
    input  logic                            l2_epoch_busy_i,
    input  logic            [          1:0] tlb_epoch_busy_i,
    output logic                            epoch_hold_o
);

  localparam int unsigned TOTAL_W = COUNT_W + 1;
  localparam logic [TOTAL_W-1:0] TOTAL_LIMIT = TOTAL_W'(OUTSTANDING_LIMIT);
  localparam int unsigned TALLY_W = $clog2(CHANNELS + 1);

  function automatic logic [TALLY_W-1:0] tally(logic [CHANNELS-1:0] bits);
    logic [TALLY_W-1:0] count;
    count = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      count = count + TALLY_W'(bits[c]);
    end
    return count;
  endfunction

  // Tokens of one counter are applied in channel order, and each one that would take the
  // counter below zero is dropped.
  function automatic logic [CHANNELS-1:0] token_drops(logic [COUNT_W-1:0] base,
                                                      logic [CHANNELS-1:0] tokens);
    logic [CHANNELS-1:0] drops;
    logic [ COUNT_W-1:0] rank;
    rank = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      rank = rank + COUNT_W'(tokens[c]);
      drops[c] = tokens[c] && (rank > base);
    end
    return drops;
  endfunction

  logic                                     running_q;
  logic       [ ENCLAVES-1:0][ EPOCH_W-1:0] epoch_q;
  logic       [ ENCLAVES-1:0][ COUNT_W-1:0] current_q;
  logic       [ ENCLAVES-1:0][ COUNT_W-1:0] previous_q;
  logic       [  TOTAL_W-1:0]               total_q;
  logic                                     accept_q;
  logic                                     underflow_q;

  // Tokens of the previous cycle
  logic       [ CHANNELS-1:0]               retire_valid_q;
  epoch_tag_t [ CHANNELS-1:0]               retire_tag_q;

  // Bump in its broadcast cycle, and the enclave broadcast in the previous cycle
  logic                                     bump_valid_q;
  logic       [ENCLAVE_W-1:0]               bump_enclave_q;
  logic       [  EPOCH_W-1:0]               bump_next_epoch_q;
  logic       [ ENCLAVES-1:0]               bump_select_q;
  logic       [ ENCLAVES-1:0]               bumped_select_q;

  // Bump wait and parked bumps
  logic                                     wait_valid_q;
  logic       [ENCLAVE_W-1:0]               wait_enclave_q;
  logic       [ ENCLAVES-1:0]               wait_select_q;
  logic       [ ENCLAVES-1:0]               parked_q;
  logic                                     hold_q;
  logic                                     requested_q;

  logic       [ ENCLAVES-1:0]               pending;
  logic       [ ENCLAVES-1:0]               half_way;
  logic       [ ENCLAVES-1:0]               unpark_ready;
  logic                                     unpark_any;
  logic       [ENCLAVE_W-1:0]               unpark_enclave;
  logic       [ ENCLAVES-1:0]               unpark_select;
  logic                                     request_pending;
  logic                                     request_park;
  logic                                     wait_open;
  logic                                     bump_accept;
  logic                                     park_from_port;
  logic                                     wait_from_port;
  logic                                     unpark;
  logic                                     wait_enter;
  logic                                     wait_valid_d;
  logic                                     busy_any;
  logic                                     bump_fire;
  logic       [  COUNT_W-1:0]               bump_previous;
  logic       [  COUNT_W-1:0]               bump_current;
  logic       [  COUNT_W-1:0]               bump_moved;
  logic       [ CHANNELS-1:0]               token_next_epoch;
  logic       [ CHANNELS-1:0]               count_fresh;
  logic       [ ENCLAVES-1:0]               counter_load;
  logic       [ ENCLAVES-1:0][ COUNT_W-1:0] current_d;
  logic       [ ENCLAVES-1:0][ COUNT_W-1:0] previous_d;
  logic       [ ENCLAVES-1:0][CHANNELS-1:0] enclave_drops;
  logic       [ CHANNELS-1:0]               token_dropped;
  logic       [  TALLY_W-1:0]               count_total;
  logic       [  TALLY_W-1:0]               applied_count;
  logic       [  TOTAL_W-1:0]               total_d;

  // Bump requests
  // A request of an enclave that already has a bump waiting or parked merges into it, since
  // that bump takes effect after the request and so serves it too. A bump into epoch 0 or 128
  // parks while the previous counter holds accesses, so that every tag held there stays less
  // than 128 epochs behind and never aliases the current epoch. In the cycle after the
  // enclave's broadcast the counter may still gain the count of a response loaded in the
  // broadcast cycle, so the park is decided there as if it had.
  assign pending = wait_select_q | parked_q;

  always_comb begin
    for (int e = 0; e < ENCLAVES; e++) begin
      half_way[e]     = epoch_q[e][EPOCH_W-2:0] == '1;
      unpark_ready[e] = parked_q[e] && (previous_q[e] == '0);
    end
  end

  assign request_pending = pending[sdn_epoch_bump_enclave_i];
  assign request_park = half_way[sdn_epoch_bump_enclave_i]
                        && ((previous_q[sdn_epoch_bump_enclave_i] != '0)
                            || bumped_select_q[sdn_epoch_bump_enclave_i]);

  // Drained parked bumps go ahead of new ones, lowest enclave first
  always_comb begin
    unpark_any     = 1'b0;
    unpark_enclave = '0;
    for (int e = ENCLAVES - 1; e >= 0; e--) begin
      if (unpark_ready[e]) begin
        unpark_any     = 1'b1;
        unpark_enclave = ENCLAVE_W'(e);
      end
    end
  end

  assign wait_open = !wait_valid_q && !unpark_any;

  // A new bump of the enclave in broadcast waits a cycle for the epoch it starts from
  assign epoch_sdn_bump_ready_o = running_q
                                  && (request_pending
                                      || (!bump_select_q[sdn_epoch_bump_enclave_i]
                                          && (request_park || wait_open)));
  assign bump_accept = sdn_epoch_bump_valid_i && epoch_sdn_bump_ready_o;
  assign park_from_port = bump_accept && !request_pending && request_park;
  assign wait_from_port = bump_accept && !request_pending && !request_park;
  assign unpark = running_q && !wait_valid_q && unpark_any;
  assign wait_enter = wait_from_port || unpark;

  always_comb begin
    for (int e = 0; e < ENCLAVES; e++) begin
      unpark_select[e] = unpark && (unpark_enclave == ENCLAVE_W'(e));
    end
  end

  // Bump wait
  // The hold is registered and keeps ownership checks in their first pass still. A check
  // launched in the cycle before the hold rose already shows in the checker's busy, so the
  // bump may take effect once the hold and every busy input have been seen together for one
  // cycle. Bumps are broadcast at least two cycles apart. The hold also covers the cycle after
  // a request at the port, when the ring node reloads its request register, so that bumps
  // queued back to back keep it up and only the first of them waits.
  assign busy_any = own_epoch_busy_i || own_epoch_resent_i || ptw_epoch_busy_i || l2_epoch_busy_i
                    || (|tlb_epoch_busy_i);
  assign bump_fire = wait_valid_q && hold_q && !busy_any && !bump_valid_q;
  assign wait_valid_d = wait_enter || (wait_valid_q && !bump_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q   <= 1'b0;
      wait_enclave_q <= '0;
      wait_select_q  <= '0;
      parked_q       <= '0;
      hold_q         <= 1'b0;
      requested_q    <= 1'b0;
    end else begin
      wait_valid_q <= wait_valid_d;
      requested_q  <= sdn_epoch_bump_valid_i;
      hold_q       <= wait_enter || wait_valid_q || sdn_epoch_bump_valid_i || requested_q;
      if (unpark) begin
        wait_enclave_q <= unpark_enclave;
        wait_select_q  <= unpark_select;
      end else if (wait_from_port) begin
        wait_enclave_q <= sdn_epoch_bump_enclave_i;
        wait_select_q  <= ENCLAVES'(1) << sdn_epoch_bump_enclave_i;
      end else if (bump_fire) begin
        wait_select_q <= '0;
      end
      if (park_from_port || unpark) begin
        parked_q <= (parked_q & ~unpark_select)
                    | (park_from_port ? ENCLAVES'(1) << sdn_epoch_bump_enclave_i : '0);
      end
    end
  end

  assign epoch_hold_o   = hold_q;
  assign epoch_parked_o = parked_q;

  // The counters that a bump adds are chosen by a one-hot select, registered when the bump
  // fires, to keep the decode off the path into the counters.
  always_comb begin
    bump_previous = '0;
    bump_current  = '0;
    for (int e = 0; e < ENCLAVES; e++) begin
      bump_previous = bump_previous | (bump_select_q[e] ? previous_q[e] : '0);
      bump_current  = bump_current | (bump_select_q[e] ? current_q[e] : '0);
    end
  end

  assign bump_moved = bump_previous + bump_current;

  assign epoch_bump_valid_o = bump_valid_q;
  assign epoch_bump_o.enclave = bump_enclave_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q         <= 1'b0;
      bump_select_q     <= '0;
      bumped_select_q   <= '0;
      bump_valid_q      <= 1'b0;
      bump_enclave_q    <= '0;
      bump_next_epoch_q <= '0;
    end else begin
      running_q       <= 1'b1;
      bump_valid_q    <= bump_fire;
      bump_select_q   <= bump_fire ? wait_select_q : '0;
      bumped_select_q <= bump_select_q;
      if (bump_fire) begin
        bump_enclave_q    <= wait_enclave_q;
        bump_next_epoch_q <= epoch_q[wait_enclave_q] + EPOCH_W'(1);
      end
    end
  end

  // Counted responses whose tag is their enclave's epoch. A response loaded in a bump cycle
  // carries the epoch before the bump and is counted in the next cycle, so it fails this
  // compare and goes to the previous counter.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      count_fresh[c] = tlb_epoch_count_tag_i[c].epoch == epoch_q[tlb_epoch_count_tag_i[c].enclave];
    end
  end

  // Retire tokens
  // Tokens are registered where they enter, so the compare and drop logic behind them
  // starts from flops. Each token is applied in the cycle after it arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= '0;
      retire_tag_q   <= '0;
    end else begin
      retire_valid_q <= core_retire_valid_i;
      for (int c = 0; c < CHANNELS; c++) begin
        if (core_retire_valid_i[c]) begin
          retire_tag_q[c] <= core_retire_tag_i[c];
        end
      end
    end
  end

  // Token epochs against the bumped enclave's next epoch
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      token_next_epoch[c] = retire_tag_q[c].epoch == bump_next_epoch_q;
    end
  end

  // Counters of each enclave
  // In a bump cycle the counter move comes first, then the tokens, each to the counter
  // that its tag names after the bump, then the counts, which all go to the previous counter.
  for (genvar e = 0; e < ENCLAVES; e++) begin : g_enclave
    localparam logic [ENCLAVE_W-1:0] ID = ENCLAVE_W'(e);

    logic                bump_here;
    logic                bumped_here;
    logic [CHANNELS-1:0] count_here;
    logic [CHANNELS-1:0] token_here;
    logic [CHANNELS-1:0] token_current;
    logic [CHANNELS-1:0] token_previous;
    logic [CHANNELS-1:0] count_current;
    logic [CHANNELS-1:0] count_previous;
    logic [ COUNT_W-1:0] current_base;
    logic [ COUNT_W-1:0] previous_base;
    logic [CHANNELS-1:0] current_drops;
    logic [CHANNELS-1:0] previous_drops;
    logic [ TALLY_W-1:0] current_added;
    logic [ TALLY_W-1:0] current_removed;
    logic [ TALLY_W-1:0] previous_added;
    logic [ TALLY_W-1:0] previous_removed;
    logic [ COUNT_W-1:0] current_delta;
    logic [ COUNT_W-1:0] previous_delta;

    assign bump_here   = bump_select_q[e];
    assign bumped_here = bumped_select_q[e];

    always_comb begin
      for (int c = 0; c < CHANNELS; c++) begin
        count_here[c] = tlb_epoch_count_valid_i[c] && (tlb_epoch_count_tag_i[c].enclave == ID);
        token_here[c] = retire_valid_q[c] && (retire_tag_q[c].enclave == ID);
        if (bump_here) begin
          token_current[c] = token_here[c] && token_next_epoch[c];
        end else begin
          token_current[c] = token_here[c] && (retire_tag_q[c].epoch == epoch_q[e]);
        end
        token_previous[c] = token_here[c] && !token_current[c];
      end
    end

    assign count_current = bump_here ? '0 : (count_here & count_fresh);
    assign count_previous = count_here & ~count_current;

    assign current_base = bump_here ? '0 : current_q[e];
    assign previous_base = bump_here ? bump_moved : previous_q[e];
    assign current_drops = token_drops(current_base, token_current);
    assign previous_drops = token_drops(previous_base, token_previous);
    assign enclave_drops[e] = current_drops | previous_drops;

    // The change is formed from the decodes alone and added in one step. A counter that the
    // tokens would take below zero keeps only this cycle's counts.
    assign current_added = tally(count_current);
    assign current_removed = tally(token_current);
    assign previous_added = tally(count_previous);
    assign previous_removed = tally(token_previous);
    assign current_delta = COUNT_W'(current_added) - COUNT_W'(current_removed);
    assign previous_delta = COUNT_W'(previous_added) - COUNT_W'(previous_removed);

    always_comb begin
      if (COUNT_W'(current_removed) > current_base) begin
        current_d[e] = COUNT_W'(current_added);
      end else begin
        current_d[e] = current_base + current_delta;
      end
      if (COUNT_W'(previous_removed) > previous_base) begin
        previous_d[e] = COUNT_W'(previous_added);
      end else begin
        previous_d[e] = previous_base + previous_delta;
      end
    end

    assign counter_load[e] = bump_here || (|count_here) || (|token_here);

    // Drained once no bump of the enclave waits or is parked, and not in the bump cycle or the
    // one after it. The second stands for a response loaded in the bump cycle and counted in
    // the next, and comes from the bump select so that no TLB path reaches the ring node.
    assign epoch_sdn_prev_zero_o[e] = (previous_q[e] == '0) && !bump_here && !bumped_here
                                      && !pending[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q[e]    <= '0;
        current_q[e]  <= '0;
        previous_q[e] <= '0;
      end else begin
        if (bump_here) begin
          epoch_q[e] <= bump_next_epoch_q;
        end
        if (counter_load[e]) begin
          current_q[e]  <= current_d[e];
          previous_q[e] <= previous_d[e];
        end
      end
    end
  end

  // Running total and the outstanding limit
  always_comb begin
    token_dropped = '0;
    for (int e = 0; e < ENCLAVES; e++) begin
      token_dropped = token_dropped | enclave_drops[e];
    end
  end

  assign count_total = tally(tlb_epoch_count_valid_i);
  assign applied_count = tally(retire_valid_q & ~token_dropped);
  assign total_d = total_q + TOTAL_W'(count_total) - TOTAL_W'(applied_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q     <= '0;
      accept_q    <= 1'b1;
      underflow_q <= 1'b0;
    end else begin
      if ((|tlb_epoch_count_valid_i) || (|retire_valid_q)) begin
        total_q <= total_d;
      end
      accept_q    <= total_d < TOTAL_LIMIT;
      underflow_q <= |token_dropped;
    end
  end

  assign epoch_tlb_accept_o             = accept_q;
  assign epoch_regs_underflow_o         = underflow_q;

  // Read-back
  assign epoch_regs_readback_o.epoch    = epoch_q[regs_epoch_enclave_i];
  assign epoch_regs_readback_o.current  = current_q[regs_epoch_enclave_i];
  assign epoch_regs_readback_o.previous = previous_q[regs_epoch_enclave_i];

endmodule
