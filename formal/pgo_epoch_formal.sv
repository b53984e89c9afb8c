// Proof harness for the epoch unit: counters, drain, the bump wait and parked bumps
//
// The core is modelled as a small pool of accesses, each holding the tag that it was loaded
// with. A load takes the epoch of its cycle, as a TLB's copy gives it, and is counted from a
// response register in the next cycle, while the access is loaded. A token names a loaded or
// held access and frees it, so the token stream is always legal. A freed access stays in the
// pool for one more cycle as retiring, because the unit applies a token in the cycle after it
// arrives. Only enclaves 0 and 1 are active, and we build the enclave inputs from one bit so
// that the other 62 enclaves are constants of the model. The busy inputs of the bump wait are
// free.

module pgo_epoch_formal
  import pgo_pkg::*;
#(
    localparam int unsigned CHANNELS = 3,
    localparam int unsigned ACCESSES = 3,
    localparam int unsigned ACCESS_W = $clog2(ACCESSES),
    localparam int unsigned COUNT_SUM_W = COUNT_W + 3
) (
    input logic                               clk_i,
    input logic                               bump_valid_i,
    input logic                               bump_enclave_i,
    input logic [ CHANNELS-1:0]               load_valid_i,
    input logic [ CHANNELS-1:0]               load_enclave_i,
    input logic [ CHANNELS-1:0]               retire_valid_i,
    input logic [ CHANNELS-1:0][ACCESS_W-1:0] retire_access_i,
    input logic [ENCLAVE_W-1:0]               readback_enclave_i,
    input logic [          5:0]               busy_i
);

  localparam int unsigned PENDING_BOUND = 6;
  localparam int unsigned PENDING_W = 3;

  // Reset in the first cycle only
  logic rst_ni;
  // The proof starts from this value, so reset is held in the first cycle only.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET
  logic started_q = 1'b0;
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Design
  logic                           bump_ready;
  logic            [ENCLAVES-1:0] prev_zero;
  logic                           broadcast_valid;
  bump_t                          broadcast;
  logic            [CHANNELS-1:0] count_valid_q;
  epoch_tag_t      [CHANNELS-1:0] count_tag_q;
  logic                           accept;
  epoch_tag_t      [CHANNELS-1:0] retire_tag;
  epoch_readback_t                readback;
  logic                           underflow;
  logic                           hold;

  pgo_epoch u_dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .sdn_epoch_bump_valid_i  (bump_valid_i),
      .sdn_epoch_bump_enclave_i(ENCLAVE_W'(bump_enclave_i)),
      .epoch_sdn_bump_ready_o  (bump_ready),
      .epoch_sdn_prev_zero_o   (prev_zero),
      .epoch_bump_valid_o      (broadcast_valid),
      .epoch_bump_o            (broadcast),
      .tlb_epoch_count_valid_i (count_valid_q),
      .tlb_epoch_count_tag_i   (count_tag_q),
      .epoch_tlb_accept_o      (accept),
      .core_retire_valid_i     (retire_valid_i),
      .core_retire_tag_i       (retire_tag),
      .regs_epoch_enclave_i    (readback_enclave_i),
      .epoch_regs_readback_o   (readback),
      .epoch_regs_underflow_o  (underflow),
      .own_epoch_busy_i        (busy_i[0]),
      .ptw_epoch_busy_i        (busy_i[1]),
      .l2_epoch_busy_i         (busy_i[2]),
      .tlb_epoch_busy_i        (busy_i[4:3]),
      .own_epoch_resent_i      (busy_i[5]),
      .epoch_hold_o            (hold)
  );

  // Epoch and counters of the two active enclaves, through the read-back port
  logic [1:0][EPOCH_W-1:0] epoch;
  logic [1:0][COUNT_W-1:0] current;
  logic [1:0][COUNT_W-1:0] previous;

  assign epoch[0]    = u_dut.epoch_q[0];
  assign epoch[1]    = u_dut.epoch_q[1];
  assign current[0]  = u_dut.current_q[0];
  assign current[1]  = u_dut.current_q[1];
  assign previous[0] = u_dut.previous_q[0];
  assign previous[1] = u_dut.previous_q[1];

  // Accesses held by the core
  typedef enum logic [1:0] {
    ACCESS_FREE,
    ACCESS_LOADED,
    ACCESS_HELD,
    ACCESS_RETIRING
  } access_e;

  access_e [ACCESSES-1:0]               access_q;
  logic    [ACCESSES-1:0]               access_enclave_q;
  logic    [ACCESSES-1:0][ EPOCH_W-1:0] access_epoch_q;
  logic    [CHANNELS-1:0][ACCESS_W-1:0] capture_access;
  logic    [ACCESSES-1:0]               captured;
  logic    [ACCESSES-1:0]               retired;

  // Each load takes the lowest free access not taken by a lower channel
  logic    [CHANNELS-1:0]               capture_room;

  always_comb begin
    logic [ACCESSES-1:0] taken;
    taken = '0;
    capture_access = '0;
    capture_room = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int a = ACCESSES - 1; a >= 0; a--) begin
        if ((access_q[a] == ACCESS_FREE) && !taken[a]) begin
          capture_access[c] = ACCESS_W'(a);
          capture_room[c]   = 1'b1;
        end
      end
      if (load_valid_i[c]) begin
        taken[capture_access[c]] = 1'b1;
      end
    end
    captured = taken;
  end

  always_comb begin
    retired = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      retire_tag[c].enclave = ENCLAVE_W'(access_enclave_q[retire_access_i[c]]);
      retire_tag[c].epoch   = access_epoch_q[retire_access_i[c]];
      if (retire_valid_i[c]) begin
        retired[retire_access_i[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_q <= {ACCESSES{ACCESS_FREE}};
    end else begin
      for (int a = 0; a < ACCESSES; a++) begin
        if (access_q[a] == ACCESS_RETIRING) begin
          access_q[a] <= ACCESS_FREE;
        end
        if (access_q[a] == ACCESS_LOADED) begin
          access_q[a] <= ACCESS_HELD;
        end
        if (retired[a]) begin
          access_q[a] <= ACCESS_RETIRING;
        end
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (load_valid_i[c]) begin
          access_q[capture_access[c]]         <= ACCESS_LOADED;
          access_enclave_q[capture_access[c]] <= load_enclave_i[c];
          access_epoch_q[capture_access[c]]   <= u_dut.epoch_q[load_enclave_i[c]];
        end
      end
    end
  end

  // Response registers, loaded with the epoch of the load cycle and counted in the next
  logic [CHANNELS-1:0][ACCESS_W-1:0] count_access_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
    end else begin
      count_valid_q <= load_valid_i;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      count_tag_q[c].enclave <= ENCLAVE_W'(load_enclave_i[c]);
      count_tag_q[c].epoch   <= u_dut.epoch_q[load_enclave_i[c]];
      count_access_q[c]      <= capture_access[c];
    end
  end

  // Environment: a load needs a free access, a token names a loaded or held one, and no access
  // is retired twice or in the cycle it is loaded
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (load_valid_i[c]) begin
          assume (capture_room[c]);
        end
        if (retire_valid_i[c]) begin
          assume (retire_access_i[c] < ACCESS_W'(ACCESSES));
          assume ((access_q[retire_access_i[c]] == ACCESS_HELD)
                  || (access_q[retire_access_i[c]] == ACCESS_LOADED));
          for (int d = 0; d < c; d++) begin
            assume (!retire_valid_i[d] || (retire_access_i[d] != retire_access_i[c]));
          end
        end
      end
    end
  end

  // Bump requests are held until taken
  logic bump_wait_q;
  logic bump_wait_enclave_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bump_wait_q <= 1'b0;
    end else begin
      bump_wait_q         <= bump_valid_i && !bump_ready;
      bump_wait_enclave_q <= bump_enclave_i;
    end
  end

  always_comb begin
    if (rst_ni && bump_wait_q) begin
      assume (bump_valid_i && (bump_enclave_i == bump_wait_enclave_q));
    end
  end

  // Counted accesses by the counter that their tag names, and accesses of an old epoch still
  // outstanding, counted or loaded
  logic [            1:0][COUNT_W-1:0] current_held;
  logic [            1:0][COUNT_W-1:0] previous_held;
  logic [            1:0]              old_held;
  logic [COUNT_SUM_W-1:0]              counter_sum;

  always_comb begin
    current_held  = '0;
    previous_held = '0;
    old_held      = '0;
    for (int a = 0; a < ACCESSES; a++) begin
      for (int e = 0; e < 2; e++) begin
        if ((access_q[a] != ACCESS_FREE) && (access_enclave_q[a] == e[0])) begin
          if (access_epoch_q[a] != epoch[e]) begin
            old_held[e] = old_held[e] || (access_q[a] == ACCESS_HELD)
                       || (access_q[a] == ACCESS_LOADED);
          end
          if ((access_q[a] != ACCESS_LOADED) && (access_epoch_q[a] == epoch[e])) begin
            current_held[e] += COUNT_W'(1);
          end else if (access_q[a] != ACCESS_LOADED) begin
            previous_held[e] += COUNT_W'(1);
          end
        end
      end
    end
    counter_sum = COUNT_SUM_W'(current[0]) + COUNT_SUM_W'(current[1])
                  + COUNT_SUM_W'(previous[0]) + COUNT_SUM_W'(previous[1]);
  end

  // Counts less applied tokens
  logic [COUNT_SUM_W-1:0] balance_q;
  logic [CHANNELS-1:0]    applied_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      balance_q <= '0;
      applied_q <= '0;
    end else begin
      applied_q <= retire_valid_i;
      balance_q <= balance_q + COUNT_SUM_W'($countones(
          count_valid_q
      )) - COUNT_SUM_W'($countones(
          applied_q
      ));
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_enclave
    always_comb begin
      if (rst_ni) begin
        current_exact : assert (current[e] == current_held[e]);
        previous_exact : assert (previous[e] == previous_held[e]);
        if (prev_zero[e]) begin
          drained_means_no_old : assert (!old_held[e]);
        end
      end
    end

    for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
      always_comb begin
        if (rst_ni && prev_zero[e] && count_valid_q[c]
            && (count_tag_q[c].enclave == ENCLAVE_W'(e))) begin
          drained_count_current : assert (count_tag_q[c].epoch == epoch[e]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      balance_is_sum : assert (balance_q == counter_sum);
      balance_is_total : assert (balance_q == COUNT_SUM_W'(u_dut.total_q));
      no_underflow : assert (!underflow);
    end
  end

  // A bump fires only with the hold up and nothing busy, and one into epoch 0 or 128 only with
  // an empty previous counter
  always_comb begin
    if (rst_ni && u_dut.bump_fire) begin
      fire_under_hold : assert (hold && (busy_i == '0));
      fire_at_wrap_drained :
      assert ((epoch[u_dut.wait_enclave_q[0]][EPOCH_W-2:0] != '1)
                                     || (previous[u_dut.wait_enclave_q[0]] == '0));
    end
  end

  // A waiting or parked bump takes effect within the bound once nothing is busy and its
  // previous counter has drained
  logic [1:0]                pending;
  logic [1:0][PENDING_W-1:0] pending_age_q;

  assign pending = {
    u_dut.wait_select_q[1] || u_dut.parked_q[1], u_dut.wait_select_q[0] || u_dut.parked_q[0]
  };

  for (genvar e = 0; e < 2; e++) begin : g_pending
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !pending[e] || (busy_i != '0) || (previous[e] != '0)) begin
        pending_age_q[e] <= '0;
      end else if (pending_age_q[e] != '1) begin
        pending_age_q[e] <= pending_age_q[e] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        pending_in_bound : assert (pending_age_q[e] < PENDING_W'(PENDING_BOUND));
        if (pending[e]) begin
          pending_not_drained : assert (!prev_zero[e]);
        end
      end
    end
  end

  // Inductive invariants, so that the proof holds from every reachable state, a wrap included
  logic [CHANNELS-1:0][ACCESS_W-1:0] retire_access_q;

  logic settled_q;

  always_ff @(posedge clk_i) begin
    retire_access_q <= retire_access_i;
    settled_q       <= rst_ni;
  end

  always_comb begin
    if (rst_ni) begin
      running : assert (!settled_q || u_dut.running_q);
      bumps_apart : assert (!(u_dut.bump_valid_q && (u_dut.bumped_select_q != '0)));
      if (u_dut.bump_valid_q) begin
        broadcast_select : assert (u_dut.bump_select_q == (ENCLAVES'(1) << u_dut.bump_enclave_q));
        broadcast_next :
        assert (u_dut.bump_next_epoch_q == u_dut.epoch_q[u_dut.bump_enclave_q] + 1'b1);
        broadcast_enclave : assert (u_dut.bump_enclave_q < ENCLAVE_W'(2));
      end else begin
        broadcast_idle : assert (u_dut.bump_select_q == '0);
      end
      bumped_two : assert (u_dut.bumped_select_q[ENCLAVES-1:2] == '0);
      bumped_one : assert (u_dut.bumped_select_q[1:0] != 2'b11);
      if (u_dut.wait_valid_q) begin
        wait_select : assert (u_dut.wait_select_q == (ENCLAVES'(1) << u_dut.wait_enclave_q));
        wait_enclave : assert (u_dut.wait_enclave_q < ENCLAVE_W'(2));
      end else begin
        wait_idle : assert (u_dut.wait_select_q == '0);
      end
      parked_two : assert (u_dut.parked_q[ENCLAVES-1:2] == '0);
      parked_apart : assert ((u_dut.parked_q & u_dut.wait_select_q) == '0);
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_wrap
    always_comb begin
      if (rst_ni) begin
        if (u_dut.parked_q[e]) begin
          parked_at_wrap : assert (epoch[e][EPOCH_W-2:0] == '1);
        end
        if (u_dut.wait_select_q[e] && (epoch[e][EPOCH_W-2:0] == '1)) begin
          waiting_at_wrap_drained : assert (previous[e] == '0);
          waiting_at_wrap_settled : assert (!u_dut.bump_select_q[e] && !u_dut.bumped_select_q[e]);
        end
      end
    end
  end

  for (genvar a = 0; a < ACCESSES; a++) begin : g_access
    logic [EPOCH_W-1:0] distance;

    assign distance = epoch[access_enclave_q[a]] - access_epoch_q[a];

    // A bump into epoch 0 or 128 needs an empty previous counter, so an old tag is never
    // older than the epoch before the last of these bumps
    always_comb begin
      if (rst_ni && (access_q[a] == ACCESS_LOADED)) begin
        loaded_epoch :
        assert ((distance == '0) || ((distance == EPOCH_W'(1))
                                     && u_dut.bumped_select_q[access_enclave_q[a]]));
      end
      if (rst_ni && (access_q[a] != ACCESS_FREE)) begin
        tag_window :
        assert (EPOCH_W'(distance - 1'b1)
                             < EPOCH_W'(epoch[access_enclave_q[a]][EPOCH_W-2:0] + 1'b1)
                             || (distance == '0));
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_token
    always_comb begin
      if (rst_ni && u_dut.retire_valid_q[c]) begin
        token_retiring : assert (access_q[retire_access_q[c]] == ACCESS_RETIRING);
        token_tag :
        assert ((u_dut.retire_tag_q[c].epoch == access_epoch_q[retire_access_q[c]])
                            && (u_dut.retire_tag_q[c].enclave
                                == ENCLAVE_W'(access_enclave_q[retire_access_q[c]])));
        for (int d = 0; d < c; d++) begin
          if (u_dut.retire_valid_q[d]) begin
            assert (retire_access_q[d] != retire_access_q[c]);
          end
        end
      end
    end
  end

  logic [ACCESSES-1:0] retiring;

  always_comb begin
    for (int a = 0; a < ACCESSES; a++) begin
      retiring[a] = access_q[a] == ACCESS_RETIRING;
    end
  end

  always_comb begin
    if (rst_ni) begin
      retiring_tokens : assert ($countones(u_dut.retire_valid_q) == $countones(retiring));
    end
  end

  // Each loaded access sits in exactly one response register, with its tag
  logic [ACCESSES-1:0] loaded;

  always_comb begin
    for (int a = 0; a < ACCESSES; a++) begin
      loaded[a] = access_q[a] == ACCESS_LOADED;
    end
  end

  always_comb begin
    if (rst_ni) begin
      loaded_counted : assert ($countones(count_valid_q) == $countones(loaded));
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_count
    always_comb begin
      if (rst_ni && count_valid_q[c]) begin
        count_loaded : assert (access_q[count_access_q[c]] == ACCESS_LOADED);
        count_tag :
        assert ((count_tag_q[c].epoch == access_epoch_q[count_access_q[c]])
                            && (count_tag_q[c].enclave
                                == ENCLAVE_W'(access_enclave_q[count_access_q[c]])));
        for (int d = 0; d < c; d++) begin
          if (count_valid_q[d]) begin
            assert (count_access_q[d] != count_access_q[c]);
          end
        end
      end
    end
  end

  // A previous counter rises only in its enclave's bump cycle, or in the cycle after it by the
  // count of a response loaded in the bump cycle
  logic [1:0]              old_count;
  logic [1:0]              old_count_last_q;
  logic [1:0]              bump_last_q;
  logic [1:0][COUNT_W-1:0] previous_last_q;

  always_comb begin
    old_count = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int e = 0; e < 2; e++) begin
        if (count_valid_q[c] && (count_tag_q[c].enclave == ENCLAVE_W'(e))
            && (count_tag_q[c].epoch != epoch[e])) begin
          old_count[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    old_count_last_q <= old_count;
    bump_last_q      <= u_dut.bump_select_q[1:0];
    previous_last_q  <= previous;
  end

  for (genvar e = 0; e < 2; e++) begin : g_rise
    always_comb begin
      if (rst_ni && settled_q) begin
        previous_rises_at_bump :
        assert ((previous[e] <= previous_last_q[e]) || bump_last_q[e] || old_count_last_q[e]);
        if (old_count[e]) begin
          old_count_after_bump : assert (u_dut.bumped_select_q[e]);
        end
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{broadcast, accept, readback, prev_zero[ENCLAVES-1:2]};

endmodule
