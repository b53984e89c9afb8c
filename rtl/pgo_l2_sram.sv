// SRAM side of the second-level TLB, laid out as one part. It holds the channels and the port
// grant, the fill's port registers, the sweep, the macros with their flop fields, the way
// compare and the registered SRAM outcome of each lane. Every macro pin comes from a register
// through the grant's port select, each port's valid bits are registered beside the macros'
// address registers, and the read data reaches the outcome registers through the compare and
// the pick alone.

module pgo_l2_sram
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Offers from the L1s
    input  logic       [     L2_CHANNELS-1:0]                   tlb_l2_req_valid_i,
    output logic       [     L2_CHANNELS-1:0]                   l2_tlb_req_ready_o,
    input  l2_req_t    [     L2_CHANNELS-1:0]                   tlb_l2_req_i,
    // Oldest request of each channel, for the superpage compare
    output l2_req_t    [     L2_CHANNELS-1:0]                   head_req_o,
    // Lanes in their compare cycle
    output logic       [        L2_LANES-1:0]                   lane_valid_o,
    output l2_req_t    [        L2_LANES-1:0]                   lane_req_o,
    output logic       [        L2_LANES-1:0]                   lane_stale_o,
    output logic       [        L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel_o,
    // SRAM outcome in the answer cycle
    output logic       [        L2_LANES-1:0]                   hit_o,
    output tlb_entry_t [        L2_LANES-1:0]                   entry_o,
    // Walk results, and fills from the miss queue
    input  logic       [MISS_QUEUE_DEPTH-1:0]                   fill_sram_i,
    input  tlb_entry_t [MISS_QUEUE_DEPTH-1:0]                   fill_entry_i,
    output logic       [MISS_QUEUE_DEPTH-1:0]                   fill_release_o,
    // Bumps and invalidations
    input  logic                                                epoch_bump_valid_i,
    input  bump_t                                               epoch_bump_i,
    input  logic                                                sdn_inval_valid_i,
    input  inval_t                                              sdn_inval_i,
    output logic                                                l2_sdn_inval_ready_o,
    output logic                                                l2_sdn_inval_busy_o
);

  localparam int unsigned PORT_W = L2_PORT_W;

  typedef enum logic [1:0] {
    FILL_IDLE    = 2'd0,
    FILL_READ    = 2'd1,
    FILL_COMPARE = 2'd2,
    FILL_WRITE   = 2'd3
  } fill_state_e;

  logic inval_taken;
  logic stale;

  assign inval_taken = sdn_inval_valid_i && l2_sdn_inval_ready_o;
  assign stale       = epoch_bump_valid_i || inval_taken;

  // Submodule connections
  logic        [   L2_PORTS-1:0]                 array_enable;
  logic        [   L2_PORTS-1:0]                 array_write;
  logic        [   L2_PORTS-1:0][  L2_SET_W-1:0] array_set;
  logic        [   L2_PORTS-1:0][   L2_WAYS-1:0] array_ways;
  tlb_entry_t  [   L2_PORTS-1:0]                 array_entry;
  logic        [   L2_PORTS-1:0][  L2_SET_W-1:0] read_set;
  logic        [   L2_PORTS-1:0][   L2_WAYS-1:0] read_valid;
  tlb_entry_t  [   L2_PORTS-1:0][   L2_WAYS-1:0] read_entry;
  logic        [L2_CHANNELS-1:0][  L2_SET_W-1:0] flag_set;
  logic        [L2_CHANNELS-1:0]                 flag;
  logic        [   L2_WAY_W-1:0]                 query_victim;
  logic        [   L2_LANES-1:0]                 touch_valid;
  logic        [   L2_LANES-1:0][  L2_SET_W-1:0] touch_set;
  logic        [   L2_LANES-1:0][  L2_WAY_W-1:0] touch_way;
  logic                                          flush;
  logic        [   L2_PORTS-1:0][   L2_WAYS-1:0] sweep_clear;
  logic                                          block_valid;
  inval_t                                        block_inval;
  logic        [   L2_PORTS-1:0]                 step_valid;
  logic        [   L2_PORTS-1:0][  L2_SET_W-1:0] step_set;
  logic                                          fragment_fill;

  logic        [   L2_PORTS-1:0][L2_SOURCES-1:0] port_source;
  logic        [   L2_PORTS-1:0]                 port_step;
  logic                                          fill_grant;
  logic        [     PORT_W-1:0]                 fill_port;
  logic        [   L2_LANES-1:0]                 lane_large;
  logic        [   L2_LANES-1:0][    PORT_W-1:0] lane_port_small;
  logic        [   L2_PORTS-1:0]                 port_lookup_q;
  logic        [   L2_PORTS-1:0]                 port_lane_q;

  // Fill registers
  fill_state_e                                   fill_state_q;
  tlb_entry_t                                    fill_entry_q;
  logic        [   L2_SET_W-1:0]                 fill_set_q;
  logic        [     PORT_W-1:0]                 fill_port_q;
  logic        [    L2_WAYS-1:0]                 fill_ways_q;
  logic        [   L2_WAY_W-1:0]                 fill_victim_q;
  logic        [   L2_SET_W-1:0]                 fill_set_next;
  logic                                          fill_pick;
  logic                                          fill_large_pending;
  tlb_entry_t                                    fill_new;
  logic        [ MQ_INDEX_W-1:0]                 fill_index;

  pgo_l2_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tlb_l2_req_valid_i(tlb_l2_req_valid_i),
      .l2_tlb_req_ready_o(l2_tlb_req_ready_o),
      .tlb_l2_req_i      (tlb_l2_req_i),
      .flag_set_o        (flag_set),
      .flag_i            (flag),
      .head_req_o        (head_req_o),
      .step_valid_i      (step_valid),
      .fill_read_i       (fill_state_q == FILL_READ),
      .fill_write_i      (fill_state_q == FILL_WRITE),
      .fill_set_next_i   (fill_set_next),
      .port_source_o     (port_source),
      .port_step_o       (port_step),
      .fill_grant_o      (fill_grant),
      .fill_port_o       (fill_port),
      .bump_valid_i      (epoch_bump_valid_i),
      .inval_taken_i     (inval_taken),
      .inval_i           (sdn_inval_i),
      .lane_valid_o      (lane_valid_o),
      .lane_req_o        (lane_req_o),
      .lane_stale_o      (lane_stale_o),
      .lane_channel_o    (lane_channel_o),
      .lane_large_o      (lane_large),
      .lane_port_small_o (lane_port_small),
      .port_lookup_q_o   (port_lookup_q),
      .port_lane_o       (port_lane_q)
  );

  // Fill pick. The ready fill in the lowest miss-queue entry is copied into the fill
  // registers and its entry freed, so that a fill waiting for a port holds no entry a walk
  // could use. A walk result is never picked in its completion cycle, because its late
  // arrival through the pick would reach the release, the fill registers and every channel's
  // clash bit.
  always_comb begin
    fill_index = '0;
    fill_new   = fill_entry_i[0];
    for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (fill_sram_i[index]) begin
        fill_index = MQ_INDEX_W'(index);
        fill_new   = fill_entry_i[index];
      end
    end
  end

  assign fill_pick = (fill_state_q == FILL_IDLE) && (fill_sram_i != '0) && !stale;
  assign fill_set_next = fill_pick ? set_of(fill_new.vpn[L2_SET_W+3:0], fill_new.size) : fill_set_q;

  always_comb begin
    fill_release_o = '0;
    if (fill_pick) begin
      fill_release_o[fill_index] = 1'b1;
    end
  end

  // Fill compare: the way that holds the same page and context, else a free way, else the
  // pseudo-LRU victim read with the set, decided from the read data and the port's valid copy
  // and registered with the record
  logic [L2_WAYS-1:0] fill_same;
  logic [L2_WAYS-1:0] fill_ways;

  always_comb begin
    logic [L2_WAY_W-1:0] way_pick;
    for (int way = 0; way < L2_WAYS; way++) begin
      fill_same[way] = read_valid[fill_port_q][way] &&
          same_page_context(read_entry[fill_port_q][way], fill_entry_q);
    end
    way_pick = fill_victim_q;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (!read_valid[fill_port_q][way]) begin
        way_pick = L2_WAY_W'(way);
      end
    end
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (fill_same[way]) begin
        way_pick = L2_WAY_W'(way);
      end
    end
    fill_ways = '0;
    fill_ways[way_pick] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FILL_IDLE;
    end else if (stale) begin
      fill_state_q <= FILL_IDLE;
    end else begin
      case (fill_state_q)
        FILL_IDLE: begin
          if (fill_pick) begin
            fill_state_q <= FILL_READ;
          end
        end
        FILL_READ: begin
          if (fill_grant) begin
            fill_state_q <= FILL_COMPARE;
          end
        end
        FILL_COMPARE: begin
          fill_state_q <= FILL_WRITE;
        end
        FILL_WRITE: begin
          if (fill_grant) begin
            fill_state_q <= FILL_IDLE;
          end
        end
        default: begin
          fill_state_q <= FILL_IDLE;
        end
      endcase
    end
  end

  // Fill payload is qualified by fill_state_q
  always_ff @(posedge clk_i) begin
    fill_set_q <= fill_set_next;
    if (fill_pick) begin
      fill_entry_q <= fill_new;
    end
    if ((fill_state_q == FILL_READ) && fill_grant) begin
      fill_port_q   <= fill_port;
      fill_victim_q <= query_victim;
    end
    if (fill_state_q == FILL_COMPARE) begin
      fill_ways_q <= fill_ways;
    end
  end

  assign fill_large_pending = (fill_state_q != FILL_IDLE) && (fill_entry_q.size == SIZE_64K);

  assign fragment_fill = fill_grant && (fill_state_q == FILL_WRITE)
      && (fill_entry_q.s1_size > fill_entry_q.size);

  // Macro pins: registers through the port select of the grant, one AND-OR per pin
  logic [L2_SOURCES-1:0][L2_SET_W-1:0] source_set;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      source_set[2*channel]   = head_req_o[channel].vpn[0+:L2_SET_W];
      source_set[2*channel+1] = head_req_o[channel].vpn[4+:L2_SET_W];
    end
    for (int step = 0; step < L2_PORTS; step++) begin
      source_set[SOURCE_STEP+step] = step_set[step];
    end
    source_set[SOURCE_FILL] = fill_set_q;
  end

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      array_enable[port] = port_source[port] != '0;
      array_write[port]  = port_source[port][SOURCE_FILL] && (fill_state_q == FILL_WRITE);
      array_ways[port]   = fill_ways_q;
      array_entry[port]  = fill_entry_q;
      array_set[port]    = '0;
      for (int source = 0; source < L2_SOURCES; source++) begin
        array_set[port] = array_set[port] | (source_set[source] & {L2_SET_W{port_source[port][source]}});
      end
    end
  end

  pgo_l2_array u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_enable_i  (array_enable),
      .port_write_i   (array_write),
      .port_set_i     (array_set),
      .port_ways_i    (array_ways),
      .port_entry_i   (array_entry),
      .source_set_i   (source_set),
      .port_source_i  (port_source),
      .write_stale_i  (stale),
      .port_set_o     (read_set),
      .port_valid_o   (read_valid),
      .port_entry_o   (read_entry),
      .flag_set_i     (flag_set),
      .flag_o         (flag),
      .pending_large_i(fill_large_pending),
      .pending_set_i  (fill_set_q),
      .query_set_i    (fill_set_q),
      .query_victim_o (query_victim),
      .touch_valid_i  (touch_valid),
      .touch_set_i    (touch_set),
      .touch_way_i    (touch_way),
      .bump_valid_i   (epoch_bump_valid_i),
      .bump_i         (epoch_bump_i),
      .flush_i        (flush),
      .sweep_clear_i  (sweep_clear)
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
      .step_valid_o        (step_valid),
      .step_set_o          (step_set),
      .port_use_i          (port_step),
      .port_valid_i        (read_valid),
      .port_entry_i        (read_entry),
      .sweep_clear_o       (sweep_clear)
  );

  // Compare cycle: tag match per way against the page and context of the lane that owns the
  // port, under the port's valid copy, with entries that a running probe or sweep covers masked
  logic [L2_PORTS-1:0][L2_WAYS-1:0] port_hit;

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        port_hit[port][way] = port_lookup_q[port] && read_valid[port][way] && entry_match(
          read_entry[port][way],
          lane_req_o[port_lane_q[port]].vpn,
          lane_req_o[port_lane_q[port]].ctx
        ) && !(block_valid && inval_match(
          read_entry[port][way], block_inval
        ));
      end
    end
  end

  // Compare cycle: the 4 KiB probe's ways in order, then the 64 KiB probe's. Each candidate
  // is chosen by a one-hot select and the entries are ORed, so that the RAM data passes one
  // AND-OR after the compare on its way to the outcome registers.
  localparam int unsigned CANDIDATES = 2 * L2_WAYS;

  logic       [L2_LANES-1:0] lane_hit;
  tlb_entry_t [L2_LANES-1:0] lane_entry;

  always_comb begin
    logic       [CANDIDATES-1:0] candidate_hit;
    logic       [CANDIDATES-1:0] candidate_pick;
    logic       [CANDIDATES-1:0] candidate_before;
    tlb_entry_t [CANDIDATES-1:0] candidate_entry;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        candidate_hit[way]           = port_hit[lane_port_small[lane]][way];
        candidate_hit[L2_WAYS+way]   = lane_large[lane] && port_hit[1][way];
        candidate_entry[way]         = read_entry[lane_port_small[lane]][way];
        candidate_entry[L2_WAYS+way] = read_entry[1][way];
      end
      if (!lane_valid_o[lane] || lane_req_o[lane].force_walk) begin
        candidate_hit = '0;
      end
      candidate_before = '0;
      for (int candidate = 1; candidate < CANDIDATES; candidate++) begin
        candidate_before[candidate] = candidate_before[candidate-1] || candidate_hit[candidate-1];
      end
      candidate_pick   = candidate_hit & ~candidate_before;

      lane_hit[lane]   = candidate_hit != '0;
      lane_entry[lane] = '0;
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        lane_entry[lane] = lane_entry[lane] |
            (candidate_entry[candidate] & {$bits(tlb_entry_t) {candidate_pick[candidate]}});
      end

      touch_valid[lane] = lane_hit[lane] && !lane_stale_o[lane];
      touch_set[lane]   = (candidate_hit[L2_WAYS-1:0] != '0) ? read_set[lane_port_small[lane]]
                                                             : read_set[1];
      touch_way[lane] = '0;
      for (int candidate = CANDIDATES - 1; candidate >= 0; candidate--) begin
        if (candidate_hit[candidate]) begin
          touch_way[lane] = L2_WAY_W'(candidate % L2_WAYS);
        end
      end
    end
  end

  // SRAM outcome registers
  logic       [L2_LANES-1:0] hit_q;
  tlb_entry_t [L2_LANES-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= lane_hit;
    end
  end

  // The entry is read only under hit_q
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_valid_o[lane]) begin
        entry_q[lane] <= lane_entry[lane];
      end
    end
  end

  assign hit_o   = hit_q;
  assign entry_o = entry_q;

endmodule
