// Fully associative array of 2 MiB, 1 GiB and 512 GiB entries in flops.
// In the address cycle we compare the oldest request of each L1 channel with every entry,
// pick its lowest match and register the pick one-hot, so the compare cycle only selects
// the granted channel's pick, masks it with the valid bits and reads the entry out.
// A fill is picked, compared, given its index and written in four cycles, one step each,
// and a bump or invalidation clears its entries at the end of its cycle and drops the fill.

module pgo_l2_super
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Compares in the grant cycle
    input  logic       [     L2_CHANNELS-1:0][       VPN_W-1:0] probe_vpn_i,
    input  xlate_ctx_t [     L2_CHANNELS-1:0]                   probe_ctx_i,
    // Searches in the next cycle, and their outcome in the answer cycle
    input  logic       [        L2_LANES-1:0]                   search_valid_i,
    input  logic       [        L2_LANES-1:0]                   search_skip_i,
    input  logic       [        L2_LANES-1:0][L2_CHANNEL_W-1:0] search_channel_i,
    output logic       [        L2_LANES-1:0]                   hit_o,
    output tlb_entry_t [        L2_LANES-1:0]                   entry_o,
    // Fills from the miss queue
    input  logic       [MISS_QUEUE_DEPTH-1:0]                   fill_super_i,
    input  tlb_entry_t [MISS_QUEUE_DEPTH-1:0]                   fill_entry_i,
    output logic       [MISS_QUEUE_DEPTH-1:0]                   fill_release_o,
    // Clears
    input  logic                                                bump_valid_i,
    input  bump_t                                               bump_i,
    input  logic                                                sdn_inval_valid_i,
    input  logic                                                inval_ready_i,
    input  inval_t                                              inval_i
);

  typedef enum logic [1:0] {
    FILL_IDLE    = 2'd0,
    FILL_COMPARE = 2'd1,
    FILL_CHOOSE  = 2'd2,
    FILL_WRITE   = 2'd3
  } fill_state_e;

  // Lowest set bit. The prefix OR takes log2 steps, where a loop that stops at the
  // first match would leave synthesis a 64-gate ripple.
  function automatic logic [L2_SUPER_ENTRIES-1:0] lowest_one(logic [L2_SUPER_ENTRIES-1:0] bits);
    logic [L2_SUPER_ENTRIES-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < L2_SUPER_ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  logic inval_valid;
  logic stale;

  assign inval_valid = sdn_inval_valid_i && inval_ready_i;
  assign stale       = bump_valid_i || inval_valid;

  logic        [L2_SUPER_ENTRIES-1:0] valid_q;
  logic        [L2_SUPER_ENTRIES-1:0] used_q;
  tlb_entry_t  [L2_SUPER_ENTRIES-1:0] entry_q;

  // Fill pipeline
  fill_state_e                        fill_state_q;
  tlb_entry_t                         fill_entry_q;
  logic        [L2_SUPER_ENTRIES-1:0] fill_same_q;
  logic        [   SUPER_INDEX_W-1:0] fill_index_q;
  logic                               fill_write;
  logic        [L2_SUPER_ENTRIES-1:0] fill_target;
  logic        [      MQ_INDEX_W-1:0] pick_index;
  logic                               pick;

  // The write of this cycle, which a bump or invalidation of the same cycle drops
  assign fill_write = (fill_state_q == FILL_WRITE) && !stale;

  always_comb begin
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      fill_target[index] = fill_write && (fill_index_q == SUPER_INDEX_W'(index));
    end
  end

  // Address cycle pick
  // The entry written at the end of this cycle takes the fill's own compare, because
  // the compare cycle reads out the fill's entry and not the one that stood here.
  logic [L2_CHANNELS-1:0]                       probe_fill_match;
  logic [L2_CHANNELS-1:0][L2_SUPER_ENTRIES-1:0] probe_match;
  logic [L2_CHANNELS-1:0][L2_SUPER_ENTRIES-1:0] probe_pick;
  logic [L2_CHANNELS-1:0][L2_SUPER_ENTRIES-1:0] probe_pick_q;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      probe_fill_match[channel] =
          entry_match(fill_entry_q, probe_vpn_i[channel], probe_ctx_i[channel]);
      for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
        probe_match[channel][index] = fill_target[index] ? probe_fill_match[channel]
            : valid_q[index] && entry_match(entry_q[index], probe_vpn_i[channel],
                                            probe_ctx_i[channel]);
      end
      probe_pick[channel] = lowest_one(probe_match[channel]);
    end
  end

  // The picks need no reset, because they are read only under valid_q and the lane's
  // valid bit, which are reset
  always_ff @(posedge clk_i) begin
    probe_pick_q <= probe_pick;
  end

  // Compare cycle readout
  // An entry cleared at the end of the address cycle has its valid bit down by now. The
  // lookup is stale then, and the mask only keeps the cleared entry from being read out.
  logic       [L2_LANES-1:0][L2_SUPER_ENTRIES-1:0] lane_pick;
  logic       [L2_LANES-1:0][L2_SUPER_ENTRIES-1:0] lane_first;
  logic       [L2_LANES-1:0]                       search_hit;
  tlb_entry_t [L2_LANES-1:0]                       search_entry;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_pick[lane] = '0;
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        if (search_channel_i[lane] == L2_CHANNEL_W'(channel)) begin
          lane_pick[lane] = probe_pick_q[channel];
        end
      end
      lane_first[lane] = lane_pick[lane] & valid_q
          & {L2_SUPER_ENTRIES{search_valid_i[lane] && !search_skip_i[lane]}};
      search_hit[lane] = lane_first[lane] != '0;
      search_entry[lane] = '0;
      for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
        search_entry[lane] = search_entry[lane] |
            (entry_q[index] & {$bits(tlb_entry_t) {lane_first[lane][index]}});
      end
    end
  end

  // Outcome registers; the entry is read only under hit_q
  logic       [L2_LANES-1:0] hit_q;
  tlb_entry_t [L2_LANES-1:0] entry_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= search_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (search_valid_i[lane]) begin
        entry_out_q[lane] <= search_entry[lane];
      end
    end
  end

  assign hit_o   = hit_q;
  assign entry_o = entry_out_q;

  // Fill pick, one fill in the steps at a time
  always_comb begin
    pick_index = '0;
    for (int index = MISS_QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (fill_super_i[index]) begin
        pick_index = MQ_INDEX_W'(index);
      end
    end
  end

  assign pick = (fill_state_q == FILL_IDLE) && (fill_super_i != '0) && !stale;

  always_comb begin
    fill_release_o = '0;
    if (pick) begin
      fill_release_o[pick_index] = 1'b1;
    end
  end

  // Fill compare, against the entries as they stand in the cycle after the pick
  logic [L2_SUPER_ENTRIES-1:0] fill_same;

  always_comb begin
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      fill_same[index] = valid_q[index] && same_page_context(entry_q[index], fill_entry_q);
    end
  end

  // Fill index choice
  // Only a clear can change the entries between the compare and the write, and a clear
  // drops the fill, so the registered vector still holds here.
  logic [SUPER_INDEX_W-1:0] same_index;
  logic [SUPER_INDEX_W-1:0] free_index;
  logic [SUPER_INDEX_W-1:0] unused_index;
  logic                     free_found;
  logic [SUPER_INDEX_W-1:0] fill_index;

  always_comb begin
    same_index   = '0;
    free_index   = '0;
    unused_index = '0;
    free_found   = 1'b0;
    for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
      if (fill_same_q[index]) begin
        same_index = SUPER_INDEX_W'(index);
      end
      if (!valid_q[index]) begin
        free_index = SUPER_INDEX_W'(index);
        free_found = 1'b1;
      end
      if (!used_q[index]) begin
        unused_index = SUPER_INDEX_W'(index);
      end
    end
    if (fill_same_q != '0) begin
      fill_index = same_index;
    end else if (free_found) begin
      fill_index = free_index;
    end else begin
      fill_index = unused_index;
    end
  end

  // Clears
  logic [L2_SUPER_ENTRIES-1:0] clear;

  always_comb begin
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      clear[index] = (bump_valid_i && bump_match(entry_q[index], bump_i)) ||
          (inval_valid && inval_match(entry_q[index], inval_i));
    end
  end

  // Used bits roll over once every entry has been used
  logic [L2_SUPER_ENTRIES-1:0] used_set;
  logic [L2_SUPER_ENTRIES-1:0] used_next;

  always_comb begin
    used_set = fill_target;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      used_set = used_set | lane_first[lane];
    end
    used_next = used_q | used_set;
    if (used_next == '1) begin
      used_next = used_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      used_q       <= '0;
      fill_state_q <= FILL_IDLE;
    end else begin
      used_q  <= used_next;
      valid_q <= (valid_q | fill_target) & ~clear;
      if (stale) begin
        fill_state_q <= FILL_IDLE;
      end else begin
        case (fill_state_q)
          FILL_IDLE: begin
            if (pick) begin
              fill_state_q <= FILL_COMPARE;
            end
          end
          FILL_COMPARE: begin
            fill_state_q <= FILL_CHOOSE;
          end
          FILL_CHOOSE: begin
            fill_state_q <= FILL_WRITE;
          end
          default: begin
            fill_state_q <= FILL_IDLE;
          end
        endcase
      end
    end
  end

  // Entry and fill payload need no reset; the valid bits and fill_state_q guard them
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      if (fill_target[index]) begin
        entry_q[index] <= fill_entry_q;
      end
    end
    if (pick) begin
      fill_entry_q <= fill_entry_i[pick_index];
    end
    if (fill_state_q == FILL_COMPARE) begin
      fill_same_q <= fill_same;
    end
    if (fill_state_q == FILL_CHOOSE) begin
      fill_index_q <= fill_index;
    end
  end

endmodule
