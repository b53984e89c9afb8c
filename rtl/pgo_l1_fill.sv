// Fill ports of a first-level TLB
//
// An L2 hit is written at the end of its answer cycle, each lane through its own write port
// (both share the itlb's single port, which sees at most one of them in a cycle). A walk
// completion is written a cycle later from a holding register through a port that no lane
// claims. Every fill target comes from a probe register that the array loads a cycle ahead,
// in the lookup's compare cycle, so only the final select waits for the L2.

module pgo_l1_fill
  import pgo_pkg::*;
#(
    parameter  int unsigned SLOTS    = 4,
    parameter  int unsigned CHANNELS = 1,
    parameter  int unsigned WRITES   = 1,
    parameter  bit          IS_DTLB  = 1'b0,
    localparam int unsigned SLOT_W   = $clog2(SLOTS),
    localparam int unsigned PROBES   = CHANNELS + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [1:0] l2_lookup_valid_i,
    input l2_lookup_resp_t [1:0] l2_lookup_resp_i,
    input logic                  l2_walk_valid_i,
    input logic                  l2_walk_leaf_i,
    input tlb_entry_t            l2_walk_entry_i,

    // Lookups of this TLB in their compare cycle, and the slots a walk completes
    input logic       [      1:0]             compare_mine_i,
    input logic       [      1:0][SLOT_W-1:0] compare_slot_i,
    input logic       [SLOTS-1:0]             walk_slots_i,
    input logic       [SLOTS-1:0][ VPN_W-1:0] slot_vpn_i,
    input xlate_ctx_t [SLOTS-1:0]             slot_ctx_i,
    input logic                               stale_i,

    // Array probes
    output logic       [PROBES-1:0]            probe_load_o,
    output logic       [PROBES-1:0][VPN_W-1:0] probe_vpn_o,
    output xlate_ctx_t [PROBES-1:0]            probe_ctx_o,

    // Walk fill waiting in the holding register
    output logic       pending_valid_o,
    output tlb_entry_t pending_entry_o,

    output logic       [WRITES-1:0]             write_load_o,
    output logic       [WRITES-1:0]             write_valid_o,
    output tlb_entry_t [WRITES-1:0]             write_entry_o,
    output logic       [WRITES-1:0][PROBES-1:0] write_source_o
);

  function automatic logic [SLOT_W-1:0] first_index(logic [SLOTS-1:0] request);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (request[s]) begin
        index = SLOT_W'(s);
      end
    end
    return index;
  endfunction

  // Holding register for walk fills
  logic                                  pending_q;
  logic       [   VPN_W-1:0]             pending_vpn_q;
  xlate_ctx_t                            pending_ctx_q;
  tlb_entry_t                            pending_entry_q;

  // One probe per lookup in its compare cycle, and one for the holding register. The data TLB
  // gives lane k probe k, and the instruction TLB has at most one lookup in a stage.
  logic                                  pending_load;
  logic       [CHANNELS-1:0]             lane_probe_valid_q;
  logic       [CHANNELS-1:0][SLOT_W-1:0] lane_probe_slot_q;
  logic       [CHANNELS-1:0]             lane_probe_valid;
  logic       [CHANNELS-1:0][SLOT_W-1:0] lane_probe_slot;

  always_comb begin
    for (int k = 0; k < CHANNELS; k++) begin
      if (CHANNELS == 1) begin
        lane_probe_valid[k] = |compare_mine_i;
        lane_probe_slot[k]  = compare_mine_i[1] ? compare_slot_i[1] : compare_slot_i[0];
      end else begin
        lane_probe_valid[k] = compare_mine_i[k];
        lane_probe_slot[k]  = compare_slot_i[k];
      end
      probe_load_o[k] = 1'b1;
      probe_vpn_o[k]  = lane_probe_valid[k] ? slot_vpn_i[lane_probe_slot[k]] : '0;
      probe_ctx_o[k]  = lane_probe_valid[k] ? slot_ctx_i[lane_probe_slot[k]] : '0;
    end
    probe_load_o[CHANNELS] = pending_load;
    if (pending_load) begin
      probe_vpn_o[CHANNELS] = slot_vpn_i[first_index(walk_slots_i)];
      probe_ctx_o[CHANNELS] = slot_ctx_i[first_index(walk_slots_i)];
    end else begin
      probe_vpn_o[CHANNELS] = pending_vpn_q;
      probe_ctx_o[CHANNELS] = pending_ctx_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_probe_valid_q <= '0;
    end else begin
      lane_probe_valid_q <= lane_probe_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_probe_slot_q <= lane_probe_slot;
  end

  // Page followed by each probe register in this cycle
  logic       [PROBES-1:0][VPN_W-1:0] held_vpn;
  xlate_ctx_t [PROBES-1:0]            held_ctx;

  always_comb begin
    for (int k = 0; k < CHANNELS; k++) begin
      held_vpn[k] = slot_vpn_i[lane_probe_slot_q[k]];
      held_ctx[k] = slot_ctx_i[lane_probe_slot_q[k]];
    end
    held_vpn[CHANNELS] = pending_vpn_q;
    held_ctx[CHANNELS] = pending_ctx_q;
  end

  // Lanes of this TLB and the probes of their slots
  logic [1:0]             lane_mine;
  logic [1:0]             lane_write;
  logic [1:0][PROBES-1:0] lane_probe;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_mine[l]  = l2_lookup_valid_i[l] && (l2_lookup_resp_i[l].dtlb == IS_DTLB);
      lane_probe[l] = '0;
      for (int k = 0; k < CHANNELS; k++) begin
        if (lane_probe_valid_q[k] && (l2_lookup_resp_i[l].slot == L1_SLOT_W'(lane_probe_slot_q[k])))
        begin
          lane_probe[l][k] = 1'b1;
        end
      end
      lane_write[l] = lane_mine[l] && (|lane_probe[l]) && (l2_lookup_resp_i[l].status == L2_HIT)
                   && !stale_i;
    end
  end

  // Port assignment
  logic [WRITES-1:0]             port_lane;
  logic [WRITES-1:0]             port_pending;
  logic                          pending_placed;
  logic [WRITES-1:0][PROBES-1:0] port_probe;
  logic [WRITES-1:0]             port_valid;

  always_comb begin
    port_lane = '0;
    if (WRITES == 1) begin
      port_lane[0] = |lane_mine;
    end else begin
      for (int w = 0; w < WRITES; w++) begin
        port_lane[w] = lane_mine[w];
      end
    end

    port_pending   = '0;
    pending_placed = 1'b0;
    for (int w = 0; w < WRITES; w++) begin
      if (!port_lane[w] && pending_q && !pending_placed) begin
        port_pending[w] = 1'b1;
        pending_placed  = 1'b1;
      end
    end

    for (int w = 0; w < WRITES; w++) begin
      int unsigned l;
      l = (WRITES == 1) ? (lane_mine[0] ? 0 : 1) : w;
      if (port_lane[w]) begin
        port_valid[w]    = lane_write[l];
        write_entry_o[w] = l2_lookup_resp_i[l].entry;
        port_probe[w]    = lane_probe[l];
      end else if (port_pending[w]) begin
        port_valid[w]    = !stale_i;
        write_entry_o[w] = pending_entry_q;
        port_probe[w]    = '0;
        port_probe[w][CHANNELS] = 1'b1;
      end else begin
        port_valid[w]    = 1'b0;
        write_entry_o[w] = '0;
        port_probe[w]    = '0;
      end
    end
  end

  // Two fills of one page in the same cycle keep only the first, so entries stay unique. The
  // first port's possible entries are compared with every probe page before the lanes are
  // sorted out, to keep the compare off the path from the L2 slot number. The second fill
  // still loads its target, which the array then leaves invalid, so that the compare of the
  // L2 entry reaches only the valid bits and not the load enables of the payload.
  assign write_load_o   = port_valid;
  assign write_source_o = port_probe;

  always_comb begin
    write_valid_o[0] = port_valid[0];
    for (int w = 1; w < WRITES; w++) begin
      logic [PROBES-1:0] lane_same;
      logic [PROBES-1:0] pending_same;
      for (int r = 0; r < PROBES; r++) begin
        lane_same[r]    = entry_match(l2_lookup_resp_i[w-1].entry, held_vpn[r], held_ctx[r]);
        pending_same[r] = entry_match(pending_entry_q, held_vpn[r], held_ctx[r]);
      end
      write_valid_o[w] = port_valid[w] && !(port_valid[w-1]
          && ((port_lane[w-1] && (|(lane_same & port_probe[w])))
              || (port_pending[w-1] && (|(pending_same & port_probe[w])))));
    end
  end

  // A walk fill waits here for one cycle; one that finds the register still full is dropped
  logic walk_write;

  assign walk_write   = l2_walk_valid_i && (|walk_slots_i) && l2_walk_leaf_i && !stale_i;
  assign pending_load = walk_write && (!pending_q || pending_placed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (stale_i) begin
      pending_q <= 1'b0;
    end else if (pending_load) begin
      pending_q <= 1'b1;
    end else if (pending_placed) begin
      pending_q <= 1'b0;
    end
  end

  // The waiting fill for the lookups of this cycle
  assign pending_valid_o = pending_q;
  assign pending_entry_o = pending_entry_q;

  always_ff @(posedge clk_i) begin
    if (pending_load) begin
      pending_vpn_q   <= probe_vpn_o[CHANNELS];
      pending_ctx_q   <= probe_ctx_o[CHANNELS];
      pending_entry_q <= l2_walk_entry_i;
    end
  end

endmodule
