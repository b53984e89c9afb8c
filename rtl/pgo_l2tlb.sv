// Second-level TLB. Up to two lookups are issued a cycle from the three L1
// channels: each takes a lane and one RAM port for the 4 KiB probe, plus a second
// port when its 64 KiB probe set may hold a 64 KiB entry, and every channel's
// request is compared with the superpage array. The next cycle picks the granted
// channel's superpage match while the RAM reads, compares the read ways, picks one
// entry by fixed priority and answers; a miss joins or takes a miss-queue entry.
// Invalidation sweeps and fills use only the ports that the lookups of a cycle leave free.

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
    output logic            [   L2_LANES-1:0] l2_tlb_lookup_valid_o,
    output l2_lookup_resp_t [   L2_LANES-1:0] l2_tlb_lookup_resp_o,
    output logic                              l2_tlb_walk_valid_o,
    output l2_walk_resp_t                     l2_tlb_walk_resp_o,
    output logic                              l2_tlb_queue_freed_o,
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

  localparam int unsigned CHANNEL_W = L2_CHANNEL_W;
  localparam int unsigned PORT_W = $clog2(L2_PORTS);
  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = '1;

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

  // Submodule connections
  logic       [   L2_PORTS-1:0]               array_enable;
  logic       [   L2_PORTS-1:0]               array_write;
  logic       [   L2_PORTS-1:0][L2_SET_W-1:0] array_set;
  logic       [   L2_PORTS-1:0][L2_WAY_W-1:0] array_way;
  tlb_entry_t [   L2_PORTS-1:0]               array_entry;
  logic       [   L2_PORTS-1:0][L2_SET_W-1:0] read_set;
  logic       [   L2_PORTS-1:0][ L2_WAYS-1:0] read_valid;
  tlb_entry_t [   L2_PORTS-1:0][ L2_WAYS-1:0] read_entry;
  logic       [L2_CHANNELS-1:0][L2_SET_W-1:0] flag_set;
  logic       [L2_CHANNELS-1:0]               flag;
  logic       [   L2_SET_W-1:0]               query_set;
  logic       [    L2_WAYS-1:0]               query_valid;
  logic       [   L2_WAY_W-1:0]               query_victim;
  logic       [   L2_LANES-1:0]               touch_valid;
  logic       [   L2_LANES-1:0][L2_SET_W-1:0] touch_set;
  logic       [   L2_LANES-1:0][L2_WAY_W-1:0] touch_way;
  logic                                       flush;
  logic       [   L2_PORTS-1:0][ L2_WAYS-1:0] sweep_clear;
  logic                                       block_valid;
  inval_t                                     block_inval;
  logic       [   L2_PORTS-1:0]               sweep_free;
  logic       [   L2_PORTS-1:0]               sweep_use;
  logic       [   L2_PORTS-1:0][L2_SET_W-1:0] sweep_set;
  logic                                       sweep_pending;
  logic       [   L2_PORTS-1:0]               sweep_near_valid;
  logic       [   L2_PORTS-1:0][L2_SET_W-1:0] sweep_near_set;
  logic                                       fragment_fill;

  // Issue: port needs of each channel
  logic       [L2_CHANNELS-1:0]               needs_large;
  logic       [L2_CHANNELS-1:0][         1:0] needs_ports;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      flag_set[channel] = tlb_l2_req_i[channel].vpn[4+:L2_SET_W];
      needs_large[channel] = flag[channel]
          && (tlb_l2_req_i[channel].vpn[4+:L2_SET_W] != tlb_l2_req_i[channel].vpn[0+:L2_SET_W]);
      if (tlb_l2_req_i[channel].force_walk) begin
        needs_ports[channel] = 2'd0;
      end else if (needs_large[channel]) begin
        needs_ports[channel] = 2'd2;
      end else begin
        needs_ports[channel] = 2'd1;
      end
    end
  end

  // Issue: round-robin grant, stopping at the first request that does not fit so
  // that a request needing both ports is never passed over indefinitely
  logic [  CHANNEL_W-1:0]                pointer_q;
  logic [     WAIT_W-1:0]                wait_q;
  logic                                  issue_hold;
  logic [L2_CHANNELS-1:0]                grant;
  logic [   L2_LANES-1:0]                lane_use;
  logic [   L2_LANES-1:0][CHANNEL_W-1:0] lane_channel;
  logic [   L2_LANES-1:0]                lane_large;
  logic [   L2_LANES-1:0][   PORT_W-1:0] lane_port_small;
  logic [   L2_LANES-1:0][   PORT_W-1:0] lane_port_large;
  logic [   L2_PORTS-1:0]                port_lookup;
  logic [   L2_PORTS-1:0][ L2_SET_W-1:0] port_lookup_set;
  logic [   L2_PORTS-1:0][ L2_LANES-1:0] port_lane;
  logic [  CHANNEL_W-1:0]                pointer_next;

  assign issue_hold = !running_q || (wait_q == WAIT_LIMIT);

  // The channels are put in round-robin order first, so that the grant below is a
  // small function of valid bits and port needs alone
  logic [L2_CHANNELS-1:0]                order_valid;
  logic [L2_CHANNELS-1:0][          1:0] order_needs;
  logic [L2_CHANNELS-1:0][CHANNEL_W-1:0] order_channel;

  always_comb begin
    for (int offset = 0; offset < L2_CHANNELS; offset++) begin
      order_channel[offset] = CHANNEL_W'(offset);
      for (int start = 1; start < L2_CHANNELS; start++) begin
        if (pointer_q == CHANNEL_W'(start)) begin
          order_channel[offset] = CHANNEL_W'((start + offset) % L2_CHANNELS);
        end
      end
      order_valid[offset] = 1'b0;
      order_needs[offset] = '0;
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        if (order_channel[offset] == CHANNEL_W'(channel)) begin
          order_valid[offset] = tlb_l2_req_valid_i[channel];
          order_needs[offset] = needs_ports[channel];
        end
      end
    end
  end

  always_comb begin
    logic [          1:0] ports_used;
    logic [          1:0] lanes_used;
    logic                 stopped;
    logic [CHANNEL_W-1:0] channel;
    logic                 channel_valid;
    logic [          1:0] channel_needs;
    logic [ L2_SET_W+3:0] channel_vpn;
    ports_used      = '0;
    lanes_used      = '0;
    stopped         = issue_hold;
    grant           = '0;
    lane_use        = '0;
    lane_channel    = '0;
    lane_large      = '0;
    lane_port_small = '0;
    lane_port_large = '0;
    port_lookup     = '0;
    port_lookup_set = '0;
    port_lane       = '0;
    pointer_next    = pointer_q;
    for (int offset = 0; offset < L2_CHANNELS; offset++) begin
      channel       = order_channel[offset];
      channel_valid = order_valid[offset];
      channel_needs = order_needs[offset];
      channel_vpn   = '0;
      for (int candidate = 0; candidate < L2_CHANNELS; candidate++) begin
        if (channel == CHANNEL_W'(candidate)) begin
          channel_vpn = tlb_l2_req_i[candidate].vpn[L2_SET_W+3:0];
        end
      end
      if (!stopped && channel_valid) begin
        if ((lanes_used < 2'(L2_LANES))
            && ({1'b0, ports_used} + {1'b0, channel_needs} <= 3'(L2_PORTS))) begin
          grant[channel] = 1'b1;
          lane_use[lanes_used[0]] = 1'b1;
          lane_channel[lanes_used[0]] = channel;
          lane_large[lanes_used[0]] = (channel_needs == 2'd2);
          lane_port_small[lanes_used[0]] = ports_used[0];
          lane_port_large[lanes_used[0]] = !ports_used[0];
          pointer_next = (channel == CHANNEL_W'(L2_CHANNELS - 1)) ? '0 : channel + CHANNEL_W'(1);
          if (channel_needs != 2'd0) begin
            port_lookup[ports_used[0]]     = 1'b1;
            port_lookup_set[ports_used[0]] = channel_vpn[0+:L2_SET_W];
            port_lane[ports_used[0]]       = L2_LANES'(1) << lanes_used[0];
          end
          if (channel_needs == 2'd2) begin
            port_lookup[1]     = 1'b1;
            port_lookup_set[1] = channel_vpn[4+:L2_SET_W];
            port_lane[1]       = L2_LANES'(1) << lanes_used[0];
          end
          ports_used = ports_used + channel_needs;
          lanes_used = lanes_used + 2'd1;
        end else begin
          stopped = 1'b1;
        end
      end
    end
  end

  assign l2_tlb_req_ready_o = grant;

  // Issue: lane requests
  l2_req_t [L2_LANES-1:0] lane_req;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_req[lane] = tlb_l2_req_i[0];
      for (int channel = 1; channel < L2_CHANNELS; channel++) begin
        if (lane_channel[lane] == CHANNEL_W'(channel)) begin
          lane_req[lane] = tlb_l2_req_i[channel];
        end
      end
    end
  end

  // Compare stage registers
  logic       [L2_LANES-1:0]                lane_valid_q;
  l2_req_t    [L2_LANES-1:0]                lane_req_q;
  logic       [L2_LANES-1:0]                lane_stale_q;
  logic       [L2_LANES-1:0]                lane_large_q;
  logic       [L2_LANES-1:0][CHANNEL_W-1:0] lane_channel_q;
  logic       [L2_LANES-1:0][   PORT_W-1:0] lane_port_small_q;
  logic       [L2_LANES-1:0][   PORT_W-1:0] lane_port_large_q;
  logic       [L2_PORTS-1:0]                port_lookup_q;
  logic       [L2_PORTS-1:0][    VPN_W-1:0] port_vpn_q;
  xlate_ctx_t [L2_PORTS-1:0]                port_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q     <= '0;
      lane_valid_q  <= '0;
      lane_stale_q  <= '0;
      port_lookup_q <= '0;
    end else begin
      pointer_q     <= pointer_next;
      lane_valid_q  <= lane_use;
      lane_stale_q  <= {L2_LANES{stale}};
      port_lookup_q <= port_lookup;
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
        port_vpn_q[port] <= (port_lane[port][1]) ? lane_req[1].vpn : lane_req[0].vpn;
        port_ctx_q[port] <= (port_lane[port][1]) ? lane_req[1].ctx : lane_req[0].ctx;
      end
    end
  end

  // Superpage array: every channel's request is compared in the grant cycle, and the
  // compare cycle picks the granted channel's match
  logic       [L2_CHANNELS-1:0][VPN_W-1:0] probe_vpn;
  xlate_ctx_t [L2_CHANNELS-1:0]            probe_ctx;
  logic       [   L2_LANES-1:0]            search_skip;
  logic       [   L2_LANES-1:0]            super_hit;
  tlb_entry_t [   L2_LANES-1:0]            super_entry;
  logic                                    super_fill_valid;
  tlb_entry_t                              super_fill_entry;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      probe_vpn[channel] = tlb_l2_req_i[channel].vpn;
      probe_ctx[channel] = tlb_l2_req_i[channel].ctx;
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

  // Compare: tag match per way, with entries that a running sweep covers masked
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

  // Compare: fixed priority, superpage array then the 4 KiB probe then the 64 KiB probe
  logic       [L2_LANES-1:0] lane_hit;
  tlb_entry_t [L2_LANES-1:0] lane_entry;
  logic       [L2_LANES-1:0] miss_valid;
  l2_status_e [L2_LANES-1:0] miss_status;

  // The candidates are the 4 KiB probe's ways then the 64 KiB probe's ways. Each is
  // chosen by a one-hot select and the entries are ORed, so that the RAM data passes
  // one AND-OR after the compare instead of a chain of priority multiplexers.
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

      // Force-walk requests never read the array, and a lookup issued in a cycle
      // with a bump or a taken invalidation may have seen an entry cleared then
      if (lane_req_q[lane].force_walk || lane_stale_q[lane]) begin
        lane_hit[lane]    = 1'b0;
        touch_valid[lane] = 1'b0;
      end
      touch_valid[lane] = touch_valid[lane] && lane_valid_q[lane];
      miss_valid[lane]  = lane_valid_q[lane] && !lane_hit[lane] && !stale;
    end
  end

  // Answers; in a stale cycle nothing is queued and the L1 resends
  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      l2_tlb_lookup_valid_o[lane]      = lane_valid_q[lane];
      l2_tlb_lookup_resp_o[lane].dtlb  = lane_req_q[lane].dtlb;
      l2_tlb_lookup_resp_o[lane].slot  = lane_req_q[lane].slot;
      l2_tlb_lookup_resp_o[lane].entry = lane_entry[lane];
      if (lane_hit[lane]) begin
        l2_tlb_lookup_resp_o[lane].status = L2_HIT;
      end else if (stale) begin
        l2_tlb_lookup_resp_o[lane].status = L2_REFUSED;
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
  logic                              queue_freed;
  logic                              stale_full_q;

  pgo_l2_missq u_missq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .miss_valid_i        (miss_valid),
      .miss_req_i          (lane_req_q),
      .miss_status_o       (miss_status),
      .l2_ptw_walk_valid_o (l2_ptw_walk_valid_o),
      .ptw_l2_walk_ready_i (ptw_l2_walk_ready_i),
      .l2_ptw_walk_req_o   (l2_ptw_walk_req_o),
      .ptw_l2_walk_valid_i (ptw_l2_walk_valid_i),
      .ptw_l2_walk_resp_i  (ptw_l2_walk_resp_i),
      .l2_tlb_walk_valid_o (l2_tlb_walk_valid_o),
      .l2_tlb_walk_resp_o  (l2_tlb_walk_resp_o),
      .l2_tlb_queue_freed_o(queue_freed),
      .stale_i             (stale),
      .fill_sram_o         (fill_sram),
      .fill_super_o        (fill_super),
      .fill_entry_o        (fill_entry),
      .fill_release_i      (fill_release)
  );

  // A queue-full answer in a stale cycle is followed by a freed pulse, so that an
  // L1 that parks the slot instead of resending it is still released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_full_q <= 1'b0;
    end else begin
      stale_full_q <= stale && ((lane_valid_q & ~lane_hit) != '0);
    end
  end

  assign l2_tlb_queue_freed_o = queue_freed || stale_full_q;

  // The miss queue forwards a walk result from a register in the cycle after it took it, so
  // that register is the only place where the L2 holds an undelivered result
  assign l2_epoch_busy_o = l2_tlb_walk_valid_o;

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
  logic        [MQ_INDEX_W-1:0] fill_index_q;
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

  assign fill_current = fill_entry[(fill_state_q==FILL_IDLE)?fill_pick : fill_index_q];
  assign fill_set = (fill_state_q == FILL_IDLE) ? set_of(
      fill_current.vpn[L2_SET_W+3:0], fill_current.size
  ) : fill_set_q;
  assign query_set = fill_set;
  assign fill_free = ~port_lookup & ~sweep_use;
  assign sweep_free = ~port_lookup;

  // A write must not meet a read of its set on the other port. We test the write set
  // against every probe set that a waiting request or the sweep could read in this
  // cycle, not only the granted ones, to keep the port grant off this path. A held
  // issue grants nothing, so the requests cannot block a write then.
  always_comb begin
    fill_clash = 1'b0;
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      if (!issue_hold && tlb_l2_req_valid_i[channel] && !tlb_l2_req_i[channel].force_walk
          && ((tlb_l2_req_i[channel].vpn[0+:L2_SET_W] == fill_set_q)
              || (tlb_l2_req_i[channel].vpn[4+:L2_SET_W] == fill_set_q))) begin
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
    if (fill_write) begin
      fill_release[fill_index_q] = 1'b1;
    end
    if (super_fill_valid) begin
      fill_release[super_index] = 1'b1;
    end
  end

  assign fragment_fill = fill_write && (fill_current.s1_size > fill_current.size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FILL_IDLE;
      fill_index_q <= '0;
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
            fill_index_q <= fill_pick;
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
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .port_enable_i (array_enable),
      .port_write_i  (array_write),
      .port_set_i    (array_set),
      .port_way_i    (array_way),
      .port_entry_i  (array_entry),
      .port_set_o    (read_set),
      .port_valid_o  (read_valid),
      .port_entry_o  (read_entry),
      .flag_set_i    (flag_set),
      .flag_o        (flag),
      .query_set_i   (query_set),
      .query_valid_o (query_valid),
      .query_victim_o(query_victim),
      .touch_valid_i (touch_valid),
      .touch_set_i   (touch_set),
      .touch_way_i   (touch_way),
      .bump_valid_i  (epoch_bump_valid_i),
      .bump_i        (epoch_bump_i),
      .flush_i       (flush),
      .sweep_clear_i (sweep_clear)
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
