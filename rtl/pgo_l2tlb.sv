// Second-level TLB. A lookup takes three cycles. In the address cycle up to two requests are
// granted from the channel registers, the SRAM ports read the sets of their probes and every
// channel register is compared with the superpage array. In the compare cycle the ways are
// compared and the hit or miss is registered with the picked entry, and in the answer cycle a
// miss joins a walk, takes a miss-queue entry or is refused. Fills and invalidation sweeps use
// the ports that the lookups of a cycle leave free.

module pgo_l2tlb
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Lookups from the L1s
    input  logic            [L2_CHANNELS-1:0] tlb_l2_req_valid_i,
    output logic            [L2_CHANNELS-1:0] l2_tlb_req_ready_o,
    input  l2_req_t         [L2_CHANNELS-1:0] tlb_l2_req_i,
    output logic            [   L2_LANES-1:0] l2_tlb_compare_valid_o,
    output l2_slot_t        [   L2_LANES-1:0] l2_tlb_compare_o,
    output logic            [   L2_LANES-1:0] l2_tlb_lookup_valid_o,
    output l2_lookup_resp_t [   L2_LANES-1:0] l2_tlb_lookup_resp_o,
    output logic                              l2_tlb_announce_valid_o,
    output l2_slots_t                         l2_tlb_announce_o,
    output logic                              l2_tlb_walk_valid_o,
    output l2_walk_resp_t                     l2_tlb_walk_resp_o,
    output logic                              l2_tlb_wake_valid_o,
    output l2_slot_t                          l2_tlb_wake_o,
    // Walkers
    output logic                              l2_ptw_walk_valid_o,
    input  logic                              ptw_l2_walk_ready_i,
    output walk_req_t                         l2_ptw_walk_req_o,
    input  logic                              ptw_l2_walk_valid_i,
    input  walk_resp_t                        ptw_l2_walk_resp_i,
    // Bumps and invalidations
    input  logic                              epoch_bump_valid_i,
    input  bump_t                             epoch_bump_i,
    input  logic                              sdn_inval_valid_i,
    input  inval_t                            sdn_inval_i,
    output logic                              l2_sdn_inval_ready_o,
    output logic                              l2_sdn_inval_busy_o,

    // Walk results not yet delivered to the L1 slots
    output logic l2_epoch_busy_o
);

  localparam int unsigned PORT_W = L2_PORT_W;
  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(4);

  typedef enum logic [1:0] {
    FILL_IDLE    = 2'd0,
    FILL_COMPARE = 2'd1,
    FILL_WRITE   = 2'd2
  } fill_state_e;

  logic running_q;
  logic stale;
  logic inval_taken;

  assign inval_taken = sdn_inval_valid_i && l2_sdn_inval_ready_o;
  assign stale       = epoch_bump_valid_i || inval_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // A bump, or an invalidation that covers the lookup's context, makes a lookup stale
  function automatic logic lookup_stale(xlate_ctx_t ctx);
    return epoch_bump_valid_i || (inval_taken && inval_covers_ctx(ctx, sdn_inval_i));
  endfunction

  // Submodule connections
  logic       [   L2_PORTS-1:0]                   array_enable;
  logic       [   L2_PORTS-1:0]                   array_write;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] array_set;
  logic       [   L2_PORTS-1:0][    L2_WAY_W-1:0] array_way;
  tlb_entry_t [   L2_PORTS-1:0]                   array_entry;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] read_set;
  logic       [   L2_PORTS-1:0][     L2_WAYS-1:0] read_valid;
  tlb_entry_t [   L2_PORTS-1:0][     L2_WAYS-1:0] read_entry;
  logic       [L2_CHANNELS-1:0][    L2_SET_W-1:0] flag_set;
  logic       [L2_CHANNELS-1:0]                   flag;
  logic       [   L2_SET_W-1:0]                   query_set;
  logic       [    L2_WAYS-1:0]                   query_valid;
  logic       [   L2_WAY_W-1:0]                   query_victim;
  logic       [   L2_LANES-1:0]                   touch_valid;
  logic       [   L2_LANES-1:0][    L2_SET_W-1:0] touch_set;
  logic       [   L2_LANES-1:0][    L2_WAY_W-1:0] touch_way;
  logic                                           flush;
  logic       [   L2_PORTS-1:0][     L2_WAYS-1:0] sweep_clear;
  logic                                           block_valid;
  inval_t                                         block_inval;
  logic       [   L2_PORTS-1:0]                   sweep_free;
  logic       [   L2_PORTS-1:0]                   sweep_use;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] sweep_set;
  logic                                           sweep_pending;
  logic       [   L2_PORTS-1:0]                   sweep_near_valid;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] sweep_near_set;
  logic                                           fragment_fill;

  // Address cycle: grant from the channel registers
  logic       [     WAIT_W-1:0]                   wait_q;
  logic                                           issue_hold;
  logic       [L2_CHANNELS-1:0]                   channel_valid;
  l2_req_t    [L2_CHANNELS-1:0]                   channel_req;
  logic       [   L2_LANES-1:0]                   lane_use;
  logic       [   L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel;
  logic       [   L2_LANES-1:0]                   lane_large;
  logic       [   L2_LANES-1:0][      PORT_W-1:0] lane_port_small;
  logic       [   L2_LANES-1:0][      PORT_W-1:0] lane_port_large;
  l2_req_t    [   L2_LANES-1:0]                   lane_req;
  logic       [   L2_PORTS-1:0]                   port_lookup;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] port_lookup_set;
  logic       [   L2_PORTS-1:0][       VPN_W-1:0] port_vpn;
  xlate_ctx_t [   L2_PORTS-1:0]                   port_ctx;
  logic       [   L2_PORTS-1:0]                   large_written;
  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] large_written_set;

  assign issue_hold = !running_q || (wait_q == WAIT_LIMIT);

  pgo_l2_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tlb_l2_req_valid_i (tlb_l2_req_valid_i),
      .l2_tlb_req_ready_o (l2_tlb_req_ready_o),
      .tlb_l2_req_i       (tlb_l2_req_i),
      .flag_set_o         (flag_set),
      .flag_i             (flag),
      .large_written_i    (large_written),
      .large_written_set_i(large_written_set),
      .hold_i             (issue_hold),
      .channel_valid_o    (channel_valid),
      .channel_req_o      (channel_req),
      .lane_use_o         (lane_use),
      .lane_channel_o     (lane_channel),
      .lane_large_o       (lane_large),
      .lane_port_small_o  (lane_port_small),
      .lane_port_large_o  (lane_port_large),
      .lane_req_o         (lane_req),
      .port_lookup_o      (port_lookup),
      .port_lookup_set_o  (port_lookup_set),
      .port_vpn_o         (port_vpn),
      .port_ctx_o         (port_ctx)
  );

  // Compare stage registers
  logic       [L2_LANES-1:0]                   lane_valid_q;
  l2_req_t    [L2_LANES-1:0]                   lane_req_q;
  logic       [L2_LANES-1:0]                   lane_stale_q;
  logic       [L2_LANES-1:0]                   lane_large_q;
  logic       [L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel_q;
  logic       [L2_LANES-1:0][      PORT_W-1:0] lane_port_small_q;
  logic       [L2_LANES-1:0][      PORT_W-1:0] lane_port_large_q;
  logic       [L2_PORTS-1:0]                   port_lookup_q;
  logic       [L2_PORTS-1:0][       VPN_W-1:0] port_vpn_q;
  xlate_ctx_t [L2_PORTS-1:0]                   port_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q  <= '0;
      lane_stale_q  <= '0;
      port_lookup_q <= '0;
    end else begin
      lane_valid_q  <= lane_use;
      port_lookup_q <= port_lookup;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        lane_stale_q[lane] <= lookup_stale(lane_req[lane].ctx);
      end
    end
  end

  // Lookup payload is qualified by the valid flags above
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_use[lane]) begin
        lane_req_q[lane]        <= lane_req[lane];
        lane_large_q[lane]      <= lane_large[lane];
        lane_channel_q[lane]    <= lane_channel[lane];
        lane_port_small_q[lane] <= lane_port_small[lane];
        lane_port_large_q[lane] <= lane_port_large[lane];
      end
    end
    for (int port = 0; port < L2_PORTS; port++) begin
      if (port_lookup[port]) begin
        port_vpn_q[port] <= port_vpn[port];
        port_ctx_q[port] <= port_ctx[port];
      end
    end
  end

  // Superpage array: every channel register is compared in the address cycle, and the
  // compare cycle picks the lane's channel's match
  logic       [L2_CHANNELS-1:0][VPN_W-1:0] probe_vpn;
  xlate_ctx_t [L2_CHANNELS-1:0]            probe_ctx;
  logic       [   L2_LANES-1:0]            search_skip;
  logic       [   L2_LANES-1:0]            super_hit;
  tlb_entry_t [   L2_LANES-1:0]            super_entry;
  logic                                    super_fill_valid;
  tlb_entry_t                              super_fill_entry;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      probe_vpn[channel] = channel_req[channel].vpn;
      probe_ctx[channel] = channel_req[channel].ctx;
    end
    for (int lane = 0; lane < L2_LANES; lane++) begin
      search_skip[lane] = lane_req_q[lane].force_walk;
    end
  end

  pgo_l2_super u_super (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .probe_vpn_i     (probe_vpn),
      .probe_ctx_i     (probe_ctx),
      .search_valid_i  (lane_valid_q),
      .search_skip_i   (search_skip),
      .search_channel_i(lane_channel_q),
      .search_hit_o    (super_hit),
      .search_entry_o  (super_entry),
      .fill_valid_i    (super_fill_valid),
      .fill_entry_i    (super_fill_entry),
      .bump_valid_i    (epoch_bump_valid_i),
      .bump_i          (epoch_bump_i),
      .inval_valid_i   (inval_taken),
      .inval_i         (sdn_inval_i)
  );

  // Compare cycle: tag match per way, with entries that a running probe or sweep covers masked
  logic [L2_PORTS-1:0][L2_WAYS-1:0] port_hit;

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        port_hit[port][way] = port_lookup_q[port] && read_valid[port][way] &&
            entry_match(read_entry[port][way], port_vpn_q[port], port_ctx_q[port]) &&
            !(block_valid && inval_match(read_entry[port][way], block_inval));
      end
    end
  end

  // Compare cycle: fixed priority, superpage array then the 4 KiB probe then the 64 KiB probe
  logic       [L2_LANES-1:0] lane_hit;
  tlb_entry_t [L2_LANES-1:0] lane_entry;

  // The candidates are the 4 KiB probe's ways then the 64 KiB probe's ways. Each is
  // chosen by a one-hot select and the entries are ORed, so that the RAM data passes
  // one AND-OR after the compare on its way to the outcome registers.
  localparam int unsigned CANDIDATES = 2 * L2_WAYS;

  always_comb begin
    logic       [CANDIDATES-1:0] candidate_hit;
    logic       [CANDIDATES-1:0] candidate_pick;
    logic       [CANDIDATES-1:0] candidate_before;
    tlb_entry_t [CANDIDATES-1:0] candidate_entry;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        candidate_hit[way]           = port_hit[lane_port_small_q[lane]][way];
        candidate_hit[L2_WAYS+way]   = lane_large_q[lane] && port_hit[lane_port_large_q[lane]][way];
        candidate_entry[way]         = read_entry[lane_port_small_q[lane]][way];
        candidate_entry[L2_WAYS+way] = read_entry[lane_port_large_q[lane]][way];
      end
      candidate_before = '0;
      for (int candidate = 1; candidate < CANDIDATES; candidate++) begin
        candidate_before[candidate] = candidate_before[candidate-1] || candidate_hit[candidate-1];
      end
      candidate_pick   = candidate_hit & ~candidate_before & {CANDIDATES{!super_hit[lane]}};

      lane_hit[lane]   = super_hit[lane] || (candidate_hit != '0);
      lane_entry[lane] = super_hit[lane] ? super_entry[lane] : '0;
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        lane_entry[lane] = lane_entry[lane] |
            (candidate_entry[candidate] & {$bits(tlb_entry_t) {candidate_pick[candidate]}});
      end

      touch_valid[lane] = !super_hit[lane] && (candidate_hit != '0);
      touch_set[lane]   = (candidate_hit[L2_WAYS-1:0] != '0) ? read_set[lane_port_small_q[lane]]
                                                             : read_set[lane_port_large_q[lane]];
      touch_way[lane] = '0;
      for (int candidate = CANDIDATES - 1; candidate >= 0; candidate--) begin
        if (candidate_hit[candidate]) begin
          touch_way[lane] = L2_WAY_W'(candidate % L2_WAYS);
        end
      end

      // Force-walk requests never read the array, and a stale lookup may have read an entry
      // that is cleared by now
      if (lane_req_q[lane].force_walk || lane_stale_q[lane]) begin
        lane_hit[lane]    = 1'b0;
        touch_valid[lane] = 1'b0;
      end
      touch_valid[lane] = touch_valid[lane] && lane_valid_q[lane];
    end
  end

  assign l2_tlb_compare_valid_o = lane_valid_q;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      l2_tlb_compare_o[lane].dtlb = lane_req_q[lane].dtlb;
      l2_tlb_compare_o[lane].slot = lane_req_q[lane].slot;
    end
  end

  // Answer stage registers: hit or miss with the picked entry, and nothing else that follows
  // the SRAM read data
  logic       [L2_LANES-1:0] answer_valid_q;
  logic       [L2_LANES-1:0] answer_stale_q;
  logic       [L2_LANES-1:0] answer_hit_q;
  l2_req_t    [L2_LANES-1:0] answer_req_q;
  tlb_entry_t [L2_LANES-1:0] answer_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= '0;
      answer_stale_q <= '0;
      answer_hit_q   <= '0;
    end else begin
      answer_valid_q <= lane_valid_q;
      for (int lane = 0; lane < L2_LANES; lane++) begin
        answer_stale_q[lane] <= lane_stale_q[lane] || lookup_stale(lane_req_q[lane].ctx);
        answer_hit_q[lane]   <= lane_hit[lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_valid_q[lane]) begin
        answer_req_q[lane]   <= lane_req_q[lane];
        answer_entry_q[lane] <= lane_entry[lane];
      end
    end
  end

  // Answer cycle: a stale lookup takes nothing, a miss is decided by the miss queue
  logic       [L2_LANES-1:0] answer_stale;
  logic       [L2_LANES-1:0] miss_valid;
  l2_status_e [L2_LANES-1:0] miss_status;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      answer_stale[lane] = answer_stale_q[lane] || lookup_stale(answer_req_q[lane].ctx);
      miss_valid[lane] = answer_valid_q[lane] && !answer_hit_q[lane] && !answer_stale[lane];

      l2_tlb_lookup_valid_o[lane] = answer_valid_q[lane];
      l2_tlb_lookup_resp_o[lane].dtlb = answer_req_q[lane].dtlb;
      l2_tlb_lookup_resp_o[lane].slot = answer_req_q[lane].slot;
      l2_tlb_lookup_resp_o[lane].entry = answer_entry_q[lane];
      if (answer_stale[lane]) begin
        l2_tlb_lookup_resp_o[lane].status = L2_STALE;
      end else if (answer_hit_q[lane]) begin
        l2_tlb_lookup_resp_o[lane].status = L2_HIT;
      end else begin
        l2_tlb_lookup_resp_o[lane].status = miss_status[lane];
      end
    end
  end

  // Miss queue
  logic       [MISS_QUEUE_DEPTH-1:0] fill_sram;
  logic       [MISS_QUEUE_DEPTH-1:0] fill_super;
  tlb_entry_t [MISS_QUEUE_DEPTH-1:0] fill_entry;
  logic       [MISS_QUEUE_DEPTH-1:0] fill_release;

  pgo_l2_missq u_missq (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lookup_valid_i         (answer_valid_q),
      .lookup_req_i           (answer_req_q),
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
      .fill_sram_o            (fill_sram),
      .fill_super_o           (fill_super),
      .fill_entry_o           (fill_entry),
      .fill_release_i         (fill_release)
  );

  // Superpage fills, one a cycle
  logic [MQ_INDEX_W-1:0] super_index;

  always_comb begin
    super_index = '0;
    for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (fill_super[index]) begin
        super_index = MQ_INDEX_W'(index);
      end
    end
  end

  assign super_fill_valid = (fill_super != '0) && !stale;
  assign super_fill_entry = fill_entry[super_index];

  // SRAM fills: read the set, compare, then write the matching way or a victim
  fill_state_e                  fill_state_q;
  logic        [  L2_SET_W-1:0] fill_set_q;
  logic                         fill_clash;
  logic        [    PORT_W-1:0] fill_port_q;
  logic        [   L2_WAYS-1:0] fill_same_q;
  logic        [MQ_INDEX_W-1:0] fill_pick;
  tlb_entry_t                   fill_current;
  logic        [  L2_SET_W-1:0] fill_set;
  logic        [  L2_PORTS-1:0] fill_free;
  logic                         fill_read;
  logic                         fill_write;
  logic        [    PORT_W-1:0] fill_port;
  logic        [  L2_WAY_W-1:0] fill_way;
  logic        [   L2_WAYS-1:0] fill_same;

  always_comb begin
    fill_pick = '0;
    for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (fill_sram[index]) begin
        fill_pick = MQ_INDEX_W'(index);
      end
    end
  end

  // The entry is copied at the read, and its miss-queue entry freed then, so that a fill that
  // waits for a port holds no entry that a walk could use
  tlb_entry_t fill_hold_q;

  always_ff @(posedge clk_i) begin
    if (fill_read) begin
      fill_hold_q <= fill_entry[fill_pick];
    end
  end

  assign fill_current = (fill_state_q == FILL_IDLE) ? fill_entry[fill_pick] : fill_hold_q;
  assign fill_set = (fill_state_q == FILL_IDLE) ? set_of(
      fill_current.vpn[L2_SET_W+3:0], fill_current.size
  ) : fill_set_q;
  assign query_set = fill_set;
  assign fill_free = ~port_lookup & ~sweep_use;
  assign sweep_free = ~port_lookup;

  // A write must not meet a read of its set on the other port. We test the write set
  // against every probe set that a channel register or the sweep could read in this cycle,
  // not only the granted ones, to keep the grant off this path. A hold cycle grants nothing,
  // so the channel registers cannot block a write then.
  always_comb begin
    fill_clash = 1'b0;
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      if (!issue_hold && channel_valid[channel] && !channel_req[channel].force_walk
          && ((channel_req[channel].vpn[0+:L2_SET_W] == fill_set_q)
              || (channel_req[channel].vpn[4+:L2_SET_W] == fill_set_q))) begin
        fill_clash = 1'b1;
      end
    end
    for (int step = 0; step < L2_PORTS; step++) begin
      if (sweep_near_valid[step] && (sweep_near_set[step] == fill_set_q)) begin
        fill_clash = 1'b1;
      end
    end
  end

  always_comb begin
    fill_read  = 1'b0;
    fill_write = 1'b0;
    fill_port  = '0;
    if (!stale) begin
      for (int port = L2_PORTS - 1; port >= 0; port--) begin
        if (fill_free[port]) begin
          if ((fill_state_q == FILL_IDLE) && (fill_sram != '0)) begin
            fill_read = 1'b1;
            fill_port = PORT_W'(port);
          end else if ((fill_state_q == FILL_WRITE) && !fill_clash) begin
            fill_write = 1'b1;
            fill_port  = PORT_W'(port);
          end
        end
      end
    end
  end

  always_comb begin
    for (int way = 0; way < L2_WAYS; way++) begin
      fill_same[way] = read_valid[fill_port_q][way] &&
          same_page_context(read_entry[fill_port_q][way], fill_current);
    end
  end

  always_comb begin
    fill_way = query_victim;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (!query_valid[way] && (fill_same_q == '0)) begin
        fill_way = L2_WAY_W'(way);
      end
    end
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (fill_same_q[way]) begin
        fill_way = L2_WAY_W'(way);
      end
    end
  end

  always_comb begin
    fill_release = '0;
    if (fill_read) begin
      fill_release[fill_pick] = 1'b1;
    end
    if (super_fill_valid) begin
      fill_release[super_index] = 1'b1;
    end
  end

  assign fragment_fill = fill_write && (fill_current.s1_size > fill_current.size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FILL_IDLE;
      fill_set_q   <= '0;
      fill_port_q  <= '0;
      fill_same_q  <= '0;
    end else if (stale) begin
      fill_state_q <= FILL_IDLE;
    end else begin
      case (fill_state_q)
        FILL_IDLE: begin
          if (fill_read) begin
            fill_state_q <= FILL_COMPARE;
            fill_set_q   <= fill_set;
            fill_port_q  <= fill_port;
          end
        end
        FILL_COMPARE: begin
          fill_state_q <= FILL_WRITE;
          fill_same_q  <= fill_same;
        end
        FILL_WRITE: begin
          if (fill_write) begin
            fill_state_q <= FILL_IDLE;
          end
        end
        default: begin
          fill_state_q <= FILL_IDLE;
        end
      endcase
    end
  end

  // Background work that waited too long holds the lookups for one cycle
  logic background_waiting;

  assign background_waiting = (sweep_pending && (sweep_use == '0))
      || (((fill_state_q == FILL_IDLE) && (fill_sram != '0)) && !fill_read && !stale)
      || ((fill_state_q == FILL_WRITE) && !fill_write && !stale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!background_waiting || (wait_q == WAIT_LIMIT)) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // RAM ports: lookups, then sweep reads, then the fill
  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      array_enable[port] = port_lookup[port] || sweep_use[port];
      array_write[port]  = 1'b0;
      array_set[port]    = port_lookup[port] ? port_lookup_set[port] : sweep_set[port];
      array_way[port]    = fill_way;
      array_entry[port]  = fill_current;
      if ((fill_read || fill_write) && (fill_port == PORT_W'(port))) begin
        array_enable[port] = 1'b1;
        array_write[port]  = fill_write;
        array_set[port]    = fill_set;
      end
    end
  end

  pgo_l2_array u_array (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .port_enable_i      (array_enable),
      .port_write_i       (array_write),
      .port_set_i         (array_set),
      .port_way_i         (array_way),
      .port_entry_i       (array_entry),
      .port_set_o         (read_set),
      .port_valid_o       (read_valid),
      .port_entry_o       (read_entry),
      .flag_set_i         (flag_set),
      .flag_o             (flag),
      .large_written_o    (large_written),
      .large_written_set_o(large_written_set),
      .query_set_i        (query_set),
      .query_valid_o      (query_valid),
      .query_victim_o     (query_victim),
      .touch_valid_i      (touch_valid),
      .touch_set_i        (touch_set),
      .touch_way_i        (touch_way),
      .bump_valid_i       (epoch_bump_valid_i),
      .bump_i             (epoch_bump_i),
      .flush_i            (flush),
      .sweep_clear_i      (sweep_clear)
  );

  pgo_l2_sweep u_sweep (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sdn_inval_valid_i   (sdn_inval_valid_i),
      .sdn_inval_i         (sdn_inval_i),
      .l2_sdn_inval_ready_o(l2_sdn_inval_ready_o),
      .l2_sdn_inval_busy_o (l2_sdn_inval_busy_o),
      .flush_o             (flush),
      .fragment_fill_i     (fragment_fill),
      .block_valid_o       (block_valid),
      .block_inval_o       (block_inval),
      .port_free_i         (sweep_free),
      .port_use_o          (sweep_use),
      .port_set_o          (sweep_set),
      .pending_o           (sweep_pending),
      .near_valid_o        (sweep_near_valid),
      .near_set_o          (sweep_near_set),
      .port_valid_i        (read_valid),
      .port_entry_i        (read_entry),
      .sweep_clear_o       (sweep_clear)
  );

endmodule
