// Channel registers and lookup grant of the second-level TLB. Each L1 channel offers a
// request, which is taken into the channel's register when that is empty or granted, with
// the 64 KiB flag of its set read and registered beside it. Up to two registered requests
// are granted a cycle, round-robin, so that ready and the SRAM addresses come from flops.

module pgo_l2_issue
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Offers from the L1s
    input  logic       [L2_CHANNELS-1:0]                   tlb_l2_req_valid_i,
    output logic       [L2_CHANNELS-1:0]                   l2_tlb_req_ready_o,
    input  l2_req_t    [L2_CHANNELS-1:0]                   tlb_l2_req_i,
    // 64 KiB flags of the offered sets
    output logic       [L2_CHANNELS-1:0][    L2_SET_W-1:0] flag_set_o,
    input  logic       [L2_CHANNELS-1:0]                   flag_i,
    // 64 KiB entries written in the previous cycle
    input  logic       [   L2_PORTS-1:0]                   large_written_i,
    input  logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] large_written_set_i,
    // Grant
    input  logic                                           hold_i,
    output logic       [L2_CHANNELS-1:0]                   channel_valid_o,
    output l2_req_t    [L2_CHANNELS-1:0]                   channel_req_o,
    output logic       [   L2_LANES-1:0]                   lane_use_o,
    output logic       [   L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel_o,
    output logic       [   L2_LANES-1:0]                   lane_large_o,
    output logic       [   L2_LANES-1:0][   L2_PORT_W-1:0] lane_port_small_o,
    output logic       [   L2_LANES-1:0][   L2_PORT_W-1:0] lane_port_large_o,
    output l2_req_t    [   L2_LANES-1:0]                   lane_req_o,
    output logic       [   L2_PORTS-1:0]                   port_lookup_o,
    output logic       [   L2_PORTS-1:0][    L2_SET_W-1:0] port_lookup_set_o,
    output logic       [   L2_PORTS-1:0][       VPN_W-1:0] port_vpn_o,
    output xlate_ctx_t [   L2_PORTS-1:0]                   port_ctx_o
);

  localparam int unsigned CHANNEL_W = L2_CHANNEL_W;

  logic                           running_q;
  logic    [L2_CHANNELS-1:0]      valid_q;
  l2_req_t [L2_CHANNELS-1:0]      req_q;
  logic    [  CHANNEL_W-1:0]      pointer_q;
  logic    [L2_CHANNELS-1:0]      grant;
  logic    [L2_CHANNELS-1:0]      take;
  logic    [L2_CHANNELS-1:0][1:0] needs_ports;
  logic    [  CHANNEL_W-1:0]      pointer_next;
  logic    [   L2_PORTS-1:0]      port_lane_1;

  assign channel_valid_o = valid_q;
  assign channel_req_o   = req_q;

  // Offers
  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      l2_tlb_req_ready_o[channel] = running_q && (!valid_q[channel] || grant[channel]);
      take[channel]               = tlb_l2_req_valid_i[channel] && l2_tlb_req_ready_o[channel];
      flag_set_o[channel]         = tlb_l2_req_i[channel].vpn[4+:L2_SET_W];
    end
  end

  // Flags. An offer's flag is registered whether or not the offer is taken, and the register
  // that applies is picked in the next cycle, so that the grant does not reach the flags. A
  // 64 KiB entry written in the previous cycle is ORed in from the array's written-entry
  // registers, because the flags it reads show it only from the next cycle.
  logic [L2_CHANNELS-1:0] taken_q;
  logic [L2_CHANNELS-1:0] offer_flag_q;
  logic [L2_CHANNELS-1:0] held_flag_q;
  logic [L2_CHANNELS-1:0] flag;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      flag[channel] = taken_q[channel] ? offer_flag_q[channel] : held_flag_q[channel];
      for (int port = 0; port < L2_PORTS; port++) begin
        if (large_written_i[port]
            && (large_written_set_i[port] == req_q[channel].vpn[4+:L2_SET_W])) begin
          flag[channel] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= take;
    end
  end

  // Flags are qualified by valid_q
  always_ff @(posedge clk_i) begin
    offer_flag_q <= flag_i;
    held_flag_q  <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      valid_q   <= '0;
    end else begin
      running_q <= 1'b1;
      valid_q   <= take | (valid_q & ~grant);
    end
  end

  // Request payload is qualified by valid_q
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      if (take[channel]) begin
        req_q[channel] <= tlb_l2_req_i[channel];
      end
    end
  end

  // Port needs
  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      if (req_q[channel].force_walk) begin
        needs_ports[channel] = 2'd0;
      end else if (flag[channel]
                   && (req_q[channel].vpn[4+:L2_SET_W] != req_q[channel].vpn[0+:L2_SET_W])) begin
        needs_ports[channel] = 2'd2;
      end else begin
        needs_ports[channel] = 2'd1;
      end
    end
  end

  // Round-robin order from the pointer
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
          order_valid[offset] = valid_q[channel];
          order_needs[offset] = needs_ports[channel];
        end
      end
    end
  end

  // Grant, stopping at the first request that does not fit, so that a request that needs
  // both ports is never passed over for ever
  always_comb begin
    logic [          1:0] ports_used;
    logic [          1:0] lanes_used;
    logic                 stopped;
    logic [CHANNEL_W-1:0] channel;
    logic [          1:0] channel_needs;
    logic [ L2_SET_W+3:0] channel_vpn;
    ports_used        = '0;
    lanes_used        = '0;
    stopped           = hold_i;
    grant             = '0;
    lane_use_o        = '0;
    lane_channel_o    = '0;
    lane_large_o      = '0;
    lane_port_small_o = '0;
    lane_port_large_o = '0;
    port_lookup_o     = '0;
    port_lookup_set_o = '0;
    port_lane_1       = '0;
    pointer_next      = pointer_q;
    for (int offset = 0; offset < L2_CHANNELS; offset++) begin
      channel       = order_channel[offset];
      channel_needs = order_needs[offset];
      channel_vpn   = '0;
      for (int candidate = 0; candidate < L2_CHANNELS; candidate++) begin
        if (channel == CHANNEL_W'(candidate)) begin
          channel_vpn = req_q[candidate].vpn[L2_SET_W+3:0];
        end
      end
      if (!stopped && order_valid[offset]) begin
        if ((lanes_used < 2'(L2_LANES))
            && ({1'b0, ports_used} + {1'b0, channel_needs} <= 3'(L2_PORTS))) begin
          grant[channel] = 1'b1;
          lane_use_o[lanes_used[0]] = 1'b1;
          lane_channel_o[lanes_used[0]] = channel;
          lane_large_o[lanes_used[0]] = (channel_needs == 2'd2);
          lane_port_small_o[lanes_used[0]] = ports_used[0];
          lane_port_large_o[lanes_used[0]] = !ports_used[0];
          pointer_next = (channel == CHANNEL_W'(L2_CHANNELS - 1)) ? '0 : channel + CHANNEL_W'(1);
          if (channel_needs != 2'd0) begin
            port_lookup_o[ports_used[0]]     = 1'b1;
            port_lookup_set_o[ports_used[0]] = channel_vpn[0+:L2_SET_W];
            port_lane_1[ports_used[0]]       = lanes_used[0];
          end
          if (channel_needs == 2'd2) begin
            port_lookup_o[1]     = 1'b1;
            port_lookup_set_o[1] = channel_vpn[4+:L2_SET_W];
            port_lane_1[1]       = lanes_used[0];
          end
          ports_used = ports_used + channel_needs;
          lanes_used = lanes_used + 2'd1;
        end else begin
          stopped = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= pointer_next;
    end
  end

  // Lane requests, and the page and context that each port compares in the next cycle
  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_req_o[lane] = req_q[0];
      for (int channel = 1; channel < L2_CHANNELS; channel++) begin
        if (lane_channel_o[lane] == CHANNEL_W'(channel)) begin
          lane_req_o[lane] = req_q[channel];
        end
      end
    end
    for (int port = 0; port < L2_PORTS; port++) begin
      port_vpn_o[port] = port_lane_1[port] ? lane_req_o[1].vpn : lane_req_o[0].vpn;
      port_ctx_o[port] = port_lane_1[port] ? lane_req_o[1].ctx : lane_req_o[0].ctx;
    end
  end

endmodule
