// Fully associative array of 2 MiB, 1 GiB and 512 GiB entries in flops.
// Two lanes search it every cycle and pick the lowest matching index. A fill
// overwrites an entry with the same page and context, else the first free entry,
// else the first one not used since the used bits last rolled over. Bumps and
// invalidations clear their entries at the end of the cycle in which they arrive.

module pgo_l2_super
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Searches
    input  logic       [L2_LANES-1:0]            search_valid_i,
    input  logic       [L2_LANES-1:0]            search_skip_i,
    input  logic       [L2_LANES-1:0][VPN_W-1:0] search_vpn_i,
    input  xlate_ctx_t [L2_LANES-1:0]            search_ctx_i,
    output logic       [L2_LANES-1:0]            search_hit_o,
    output tlb_entry_t [L2_LANES-1:0]            search_entry_o,
    // Fill
    input  logic                                 fill_valid_i,
    input  tlb_entry_t                           fill_entry_i,
    // Clears
    input  logic                                 bump_valid_i,
    input  bump_t                                bump_i,
    input  logic                                 inval_valid_i,
    input  inval_t                               inval_i
);

  logic       [L2_SUPER_ENTRIES-1:0]                       valid_q;
  logic       [L2_SUPER_ENTRIES-1:0]                       used_q;
  tlb_entry_t [L2_SUPER_ENTRIES-1:0]                       entry_q;

  // Search
  logic       [        L2_LANES-1:0][L2_SUPER_ENTRIES-1:0] lane_match;
  logic       [        L2_LANES-1:0][   SUPER_INDEX_W-1:0] lane_index;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      lane_index[lane]     = '0;
      search_hit_o[lane]   = 1'b0;
      search_entry_o[lane] = '0;
      for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
        lane_match[lane][index] = valid_q[index] &&
            entry_match(entry_q[index], search_vpn_i[lane], search_ctx_i[lane]);
      end
      for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
        if (lane_match[lane][index]) begin
          lane_index[lane] = SUPER_INDEX_W'(index);
        end
      end
      if (search_valid_i[lane] && !search_skip_i[lane] && (lane_match[lane] != '0)) begin
        search_hit_o[lane]   = 1'b1;
        search_entry_o[lane] = entry_q[lane_index[lane]];
      end
    end
  end

  // Fill slot
  logic [L2_SUPER_ENTRIES-1:0] fill_same;
  logic [   SUPER_INDEX_W-1:0] fill_index;
  logic [   SUPER_INDEX_W-1:0] free_index;
  logic [   SUPER_INDEX_W-1:0] unused_index;
  logic                        free_found;
  logic                        unused_found;

  always_comb begin
    fill_index   = '0;
    free_index   = '0;
    unused_index = '0;
    free_found   = 1'b0;
    unused_found = 1'b0;
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      fill_same[index] = valid_q[index] && same_page_context(entry_q[index], fill_entry_i);
    end
    for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        free_index = SUPER_INDEX_W'(index);
        free_found = 1'b1;
      end
      if (!used_q[index]) begin
        unused_index = SUPER_INDEX_W'(index);
        unused_found = 1'b1;
      end
    end
    if (fill_same != '0) begin
      for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
        if (fill_same[index]) begin
          fill_index = SUPER_INDEX_W'(index);
        end
      end
    end else if (free_found) begin
      fill_index = free_index;
    end else if (unused_found) begin
      fill_index = unused_index;
    end
  end

  // Clears
  logic [L2_SUPER_ENTRIES-1:0] clear;

  always_comb begin
    for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
      clear[index] = (bump_valid_i && bump_match(entry_q[index], bump_i)) ||
          (inval_valid_i && inval_match(entry_q[index], inval_i));
    end
  end

  // Used bits roll over once every entry has been used
  logic [L2_SUPER_ENTRIES-1:0] used_set;
  logic [L2_SUPER_ENTRIES-1:0] used_next;

  always_comb begin
    used_set = '0;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (search_hit_o[lane]) begin
        used_set[lane_index[lane]] = 1'b1;
      end
    end
    if (fill_valid_i) begin
      used_set[fill_index] = 1'b1;
    end
    used_next = used_q | used_set;
    if (used_next == '1) begin
      used_next = used_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      used_q <= used_next;
      for (int index = 0; index < L2_SUPER_ENTRIES; index++) begin
        if (fill_valid_i && (fill_index == SUPER_INDEX_W'(index))) begin
          valid_q[index] <= 1'b1;
        end else if (clear[index]) begin
          valid_q[index] <= 1'b0;
        end
      end
    end
  end

  // Entry payload needs no reset; the valid bits guard it
  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      entry_q[fill_index] <= fill_entry_i;
    end
  end

endmodule
