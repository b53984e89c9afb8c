// Channels and port grant of the second-level TLB. Each L1 channel is a queue of two
// requests, ready while it holds fewer than two, and each request carries its port need and
// 64 KiB flag from the cycle it was taken. The grant gives the SRAM ports to the oldest
// request of each channel in round-robin order, then to the sweep and the fill, and works on
// registers only, so that the macro pins see nothing but its port select.

module pgo_l2_issue
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Offers from the L1s
    input  logic    [L2_CHANNELS-1:0]                   tlb_l2_req_valid_i,
    output logic    [L2_CHANNELS-1:0]                   l2_tlb_req_ready_o,
    input  l2_req_t [L2_CHANNELS-1:0]                   tlb_l2_req_i,
    // 64 KiB flags of the offered sets
    output logic    [L2_CHANNELS-1:0][    L2_SET_W-1:0] flag_set_o,
    input  logic    [L2_CHANNELS-1:0]                   flag_i,
    // Oldest request of each channel
    output l2_req_t [L2_CHANNELS-1:0]                   head_req_o,
    // Background work
    input  logic    [   L2_PORTS-1:0]                   step_valid_i,
    input  logic                                        fill_read_i,
    input  logic                                        fill_write_i,
    input  logic    [   L2_SET_W-1:0]                   fill_set_next_i,
    // Port grant
    output logic    [   L2_PORTS-1:0][  L2_SOURCES-1:0] port_source_o,
    output logic    [   L2_PORTS-1:0]                   port_step_o,
    output logic                                        fill_grant_o,
    output logic    [  L2_PORT_W-1:0]                   fill_port_o,
    // Events that make the granted lookups stale
    input  logic                                        bump_valid_i,
    input  logic                                        inval_taken_i,
    input  inval_t                                      inval_i,
    // Lanes in their compare cycle
    output logic    [   L2_LANES-1:0]                   lane_valid_o,
    output l2_req_t [   L2_LANES-1:0]                   lane_req_o,
    output logic    [   L2_LANES-1:0]                   lane_stale_o,
    output logic    [   L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel_o,
    output logic    [   L2_LANES-1:0]                   lane_large_o,
    output logic    [   L2_LANES-1:0][   L2_PORT_W-1:0] lane_port_small_o,
    output logic    [   L2_PORTS-1:0]                   port_lookup_q_o,
    output logic    [   L2_PORTS-1:0]                   port_lane_o
);

  localparam int unsigned CHANNEL_W = L2_CHANNEL_W;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(4);

  typedef enum logic [1:0] {
    NEEDS_NONE = 2'd0,
    NEEDS_ONE  = 2'd1,
    NEEDS_TWO  = 2'd2
  } needs_e;

  logic    [L2_CHANNELS-1:0]              ready_q;
  logic    [L2_CHANNELS-1:0][QUEUE_W-1:0] count_q;
  l2_req_t [L2_CHANNELS-1:0][  DEPTH-1:0] entry_q;
  needs_e  [L2_CHANNELS-1:0][  DEPTH-1:0] needs_q;
  logic    [L2_CHANNELS-1:0][  DEPTH-1:0] clash_q;
  logic    [     WAIT_W-1:0]              wait_q;

  logic    [L2_CHANNELS-1:0]              take;
  logic    [L2_CHANNELS-1:0]              grant;
  logic    [   L2_LANES-1:0]              lane_use;
  logic    [L2_CHANNELS-1:0]              head_valid;

  // Offers
  // Ready is a register of its own, loaded from the next count, so that the port leaves a
  // flop behind the part's long clock tree with no gate after it.
  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      l2_tlb_req_ready_o[channel] = ready_q[channel];
      take[channel]               = tlb_l2_req_valid_i[channel] && l2_tlb_req_ready_o[channel];
      flag_set_o[channel]         = tlb_l2_req_i[channel].vpn[4+:L2_SET_W];
      head_valid[channel]         = count_q[channel] != '0;
      head_req_o[channel]         = entry_q[channel][0];
    end
  end

  // Port need of an offered request, from the flag of its set as it reads now
  function automatic needs_e offer_needs(logic force_walk, logic [L2_SET_W+3:0] vpn, logic flag);
    needs_e needs;
    if (force_walk) begin
      needs = NEEDS_NONE;
    end else if (flag && (vpn[4+:L2_SET_W] != vpn[0+:L2_SET_W])) begin
      needs = NEEDS_TWO;
    end else begin
      needs = NEEDS_ONE;
    end
    return needs;
  endfunction

  // Whether a request can read the set that the fill writes
  function automatic logic probes_set(logic [L2_SET_W+3:0] vpn, needs_e needs,
                                      logic [L2_SET_W-1:0] set);
    return ((needs != NEEDS_NONE) && (vpn[0+:L2_SET_W] == set))
        || ((needs == NEEDS_TWO) && (vpn[4+:L2_SET_W] == set));
  endfunction

  // Queues. The oldest request sits in entry 0, and a taken request goes behind the ones
  // that stay. Each request's clash with the fill's next set is worked out before the grant
  // moves it, so that only a select follows the grant.
  l2_req_t [L2_CHANNELS-1:0][DEPTH-1:0] entry_next;
  needs_e  [L2_CHANNELS-1:0][DEPTH-1:0] needs_next;
  logic    [L2_CHANNELS-1:0][DEPTH-1:0] clash_next;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      logic   [QUEUE_W-1:0] stay;
      needs_e               needs_in;
      logic   [  DEPTH-1:0] clash_held;
      logic                 clash_in;
      stay = count_q[channel] - QUEUE_W'(grant[channel]);
      needs_in = offer_needs(tlb_l2_req_i[channel].force_walk,
                             tlb_l2_req_i[channel].vpn[L2_SET_W+3:0], flag_i[channel]);
      for (int position = 0; position < DEPTH; position++) begin
        clash_held[position] = probes_set(entry_q[channel][position].vpn[L2_SET_W+3:0],
                                          needs_q[channel][position], fill_set_next_i);
      end
      clash_in = probes_set(tlb_l2_req_i[channel].vpn[L2_SET_W+3:0], needs_in, fill_set_next_i);
      entry_next[channel] = entry_q[channel];
      needs_next[channel] = needs_q[channel];
      clash_next[channel] = clash_held;
      if (grant[channel]) begin
        entry_next[channel][0] = entry_q[channel][1];
        needs_next[channel][0] = needs_q[channel][1];
        clash_next[channel][0] = clash_held[1];
      end
      for (int position = 0; position < DEPTH; position++) begin
        if (take[channel] && (stay == QUEUE_W'(position))) begin
          entry_next[channel][position] = tlb_l2_req_i[channel];
          needs_next[channel][position] = needs_in;
          clash_next[channel][position] = clash_in;
        end
      end
    end
  end

  logic [L2_CHANNELS-1:0][QUEUE_W-1:0] count_next;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      count_next[channel] = count_q[channel] + QUEUE_W'(take[channel]) - QUEUE_W'(grant[channel]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      count_q <= '0;
    end else begin
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        ready_q[channel] <= count_next[channel] < QUEUE_W'(DEPTH);
        count_q[channel] <= count_next[channel];
      end
    end
  end

  // Request payload, need and clash bits are qualified by count_q
  always_ff @(posedge clk_i) begin
    entry_q <= entry_next;
    needs_q <= needs_next;
    clash_q <= clash_next;
  end

  // Hold. Background work that could have used a port and got none is counted, and after
  // four such cycles port 1 is kept for it for one cycle.
  logic hold;
  logic fill_ready;
  logic background_ready;
  logic background_served;
  logic write_allowed;

  assign hold              = wait_q == WAIT_LIMIT;
  assign write_allowed     = fill_write_i && (step_valid_i == '0);
  assign background_ready  = (step_valid_i != '0) || fill_read_i || write_allowed;
  assign background_served = (port_step_o != '0) || fill_grant_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (hold || !background_ready || background_served) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // The fill writes only while no oldest request can read its set, except in a hold cycle,
  // in which the grant passes over the requests that can
  logic clash_any;
  logic hold_write;

  always_comb begin
    clash_any = 1'b0;
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      if (head_valid[channel] && clash_q[channel][0]) begin
        clash_any = 1'b1;
      end
    end
  end

  assign hold_write = hold && write_allowed;
  assign fill_ready = fill_read_i || (write_allowed && (hold || !clash_any));

  // Lookup grant. A request that does not fit is passed over, and the pointer goes to the
  // first one passed over, so that it comes first in the next cycle. The grant is worked out
  // for each place the pointer can hold, and the pointer only selects one of them, which keeps
  // the pointer's decode off the way to the macro pins.
  typedef struct packed {
    logic [L2_CHANNELS-1:0]              grant;
    logic [L2_LANES-1:0]                 lane_use;
    logic [L2_LANES-1:0][CHANNEL_W-1:0]  lane_channel;
    logic [L2_LANES-1:0]                 lane_large;
    logic [L2_LANES-1:0][L2_PORT_W-1:0]  lane_port_small;
    logic [L2_PORTS-1:0]                 port_lookup;
    logic [L2_PORTS-1:0][CHANNEL_W-1:0]  port_channel;
    logic [L2_PORTS-1:0]                 port_large;
    logic [L2_PORTS-1:0]                 port_lane;
    logic [L2_PORTS-1:0]                 port_step;
    logic                                fill_grant;
    logic [L2_PORT_W-1:0]                fill_port;
    logic [L2_PORTS-1:0][L2_SOURCES-1:0] port_source;
    logic [L2_CHANNELS-1:0]              pointer_next;
  } grant_t;

  function automatic grant_t grant_from(int unsigned start, logic [L2_CHANNELS-1:0] valid,
                                        needs_e [L2_CHANNELS-1:0] needs,
                                        logic [L2_CHANNELS-1:0] eligible, logic [1:0] ports_free,
                                        logic [L2_PORTS-1:0] steps, logic fill_wants);
    grant_t                     result;
    logic        [L2_PORTS-1:0] free;
    logic                       step;
    logic        [         1:0] ports_used;
    logic        [         1:0] lanes_used;
    logic                       passed;
    int unsigned                channel;
    result                     = '0;
    ports_used                 = '0;
    lanes_used                 = '0;
    passed                     = 1'b0;
    result.pointer_next[start] = 1'b1;
    for (int unsigned offset = 0; offset < L2_CHANNELS; offset++) begin
      channel = (start + offset) % L2_CHANNELS;
      if (valid[channel]) begin
        if ((lanes_used < 2'(L2_LANES)) && ((3'(ports_used) + 3'(needs[channel])) <= 3'(ports_free))
            && eligible[channel]) begin
          result.grant[channel]                 = 1'b1;
          result.lane_use[lanes_used[0]]        = 1'b1;
          result.lane_channel[lanes_used[0]]    = CHANNEL_W'(channel);
          result.lane_large[lanes_used[0]]      = needs[channel] == NEEDS_TWO;
          result.lane_port_small[lanes_used[0]] = ports_used[0];
          if (needs[channel] != NEEDS_NONE) begin
            result.port_lookup[ports_used[0]]  = 1'b1;
            result.port_channel[ports_used[0]] = CHANNEL_W'(channel);
            result.port_lane[ports_used[0]]    = lanes_used[0];
          end
          if (needs[channel] == NEEDS_TWO) begin
            result.port_lookup[1]  = 1'b1;
            result.port_channel[1] = CHANNEL_W'(channel);
            result.port_large[1]   = 1'b1;
            result.port_lane[1]    = lanes_used[0];
          end
          ports_used = ports_used + 2'(needs[channel]);
          lanes_used = lanes_used + 2'd1;
          if (!passed) begin
            result.pointer_next = '0;
            result.pointer_next[(channel+1)%L2_CHANNELS] = 1'b1;
          end
        end else if (!passed) begin
          passed                       = 1'b1;
          result.pointer_next          = '0;
          result.pointer_next[channel] = 1'b1;
        end
      end
    end

    // The sweep takes its steps in order on the ports that the lookups leave, and the fill
    // takes the lowest port left
    free = ~result.port_lookup;
    step = 1'b0;
    for (int port = 0; port < L2_PORTS; port++) begin
      if (free[port] && steps[step]) begin
        result.port_step[port] = 1'b1;
        free[port] = 1'b0;
        step = 1'b1;
      end
    end
    for (int port = L2_PORTS - 1; port >= 0; port--) begin
      if (free[port] && fill_wants) begin
        result.fill_grant = 1'b1;
        result.fill_port  = L2_PORT_W'(port);
      end
    end

    // One-hot source of each port's pins
    for (int port = 0; port < L2_PORTS; port++) begin
      if (result.port_lookup[port]) begin
        result.port_source[port][2*result.port_channel[port]+32'(result.port_large[port])] = 1'b1;
      end else if (result.port_step[port]) begin
        result.port_source[port][SOURCE_STEP+32'((port!=0)&&result.port_step[0])] = 1'b1;
      end else if (result.fill_grant && (result.fill_port == L2_PORT_W'(port))) begin
        result.port_source[port][SOURCE_FILL] = 1'b1;
      end
    end
    return result;
  endfunction

  logic   [L2_CHANNELS-1:0]                pointer_q;
  needs_e [L2_CHANNELS-1:0]                head_needs;
  logic   [L2_CHANNELS-1:0]                head_eligible;
  grant_t [L2_CHANNELS-1:0]                by_start;
  grant_t                                  chosen;
  logic   [   L2_LANES-1:0][CHANNEL_W-1:0] lane_channel;
  logic   [   L2_LANES-1:0]                lane_large;
  logic   [   L2_LANES-1:0][L2_PORT_W-1:0] lane_port_small;
  logic   [   L2_PORTS-1:0]                port_lane;
  logic   [   L2_PORTS-1:0]                port_lookup;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      head_needs[channel]    = needs_q[channel][0];
      head_eligible[channel] = !(hold_write && clash_q[channel][0]);
    end
    for (int start = 0; start < L2_CHANNELS; start++) begin
      by_start[start] = grant_from(
        start,
        head_valid,
        head_needs,
        head_eligible,
        hold ? 2'd1 : 2'(L2_PORTS),
        step_valid_i,
        fill_ready
      );
    end
    chosen = '0;
    for (int start = 0; start < L2_CHANNELS; start++) begin
      if (pointer_q[start]) begin
        chosen = chosen | by_start[start];
      end
    end
  end

  assign grant           = chosen.grant;
  assign lane_use        = chosen.lane_use;
  assign lane_channel    = chosen.lane_channel;
  assign lane_large      = chosen.lane_large;
  assign lane_port_small = chosen.lane_port_small;
  assign port_lookup     = chosen.port_lookup;
  assign port_step_o     = chosen.port_step;
  assign fill_grant_o    = chosen.fill_grant;
  assign fill_port_o     = chosen.fill_port;
  assign port_source_o   = chosen.port_source;
  assign port_lane       = chosen.port_lane;

  // The pointer is one-hot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= L2_CHANNELS'(1);
    end else begin
      pointer_q <= chosen.pointer_next;
    end
  end

  // Compare-cycle lane registers
  function automatic logic lookup_stale(xlate_ctx_t ctx);
    return bump_valid_i || (inval_taken_i && inval_covers_ctx(ctx, inval_i));
  endfunction

  l2_req_t [L2_LANES-1:0] lane_req;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_req[lane] = entry_q[0][0];
      for (int channel = 1; channel < L2_CHANNELS; channel++) begin
        if (lane_channel[lane] == CHANNEL_W'(channel)) begin
          lane_req[lane] = entry_q[channel][0];
        end
      end
    end
  end

  logic    [L2_LANES-1:0]                lane_valid_q;
  logic    [L2_LANES-1:0]                lane_stale_q;
  l2_req_t [L2_LANES-1:0]                lane_req_q;
  logic    [L2_LANES-1:0][CHANNEL_W-1:0] lane_channel_q;
  logic    [L2_LANES-1:0]                lane_large_q;
  logic    [L2_LANES-1:0][L2_PORT_W-1:0] lane_port_small_q;
  logic    [L2_PORTS-1:0]                port_lookup_q;
  logic    [L2_PORTS-1:0]                port_lane_q;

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

  // Lane payload is qualified by lane_valid_q, port lanes by port_lookup_q
  always_ff @(posedge clk_i) begin
    port_lane_q <= port_lane;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (lane_use[lane]) begin
        lane_req_q[lane]        <= lane_req[lane];
        lane_channel_q[lane]    <= lane_channel[lane];
        lane_large_q[lane]      <= lane_large[lane];
        lane_port_small_q[lane] <= lane_port_small[lane];
      end
    end
  end

  assign lane_valid_o      = lane_valid_q;
  assign lane_req_o        = lane_req_q;
  assign lane_stale_o      = lane_stale_q;
  assign lane_channel_o    = lane_channel_q;
  assign lane_large_o      = lane_large_q;
  assign lane_port_small_o = lane_port_small_q;
  assign port_lookup_q_o   = port_lookup_q;
  assign port_lane_o       = port_lane_q;

endmodule
