// Fully associative first-level TLB array
//
// Every lookup port compares its page and context with all entries and keeps only the
// lowest-index match, so overlapping entries left behind by a partial fence never mix. Fills
// first clear every entry that already hits their page in their context, as the probe ports
// found it, and then take the lowest such entry, or else the not-recently-used victim. Invalidations and bumps clear their
// matching entries at the end of the cycle in which they are taken.

module pgo_l1_array
  import pgo_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned LOOKUPS = 1,
    parameter int unsigned WRITES  = 1,
    parameter int unsigned PROBES  = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups
    input  logic       [LOOKUPS-1:0][VPN_W-1:0] lookup_vpn_i,
    input  xlate_ctx_t [LOOKUPS-1:0]            lookup_ctx_i,
    input  logic       [LOOKUPS-1:0]            lookup_touch_i,
    output logic       [LOOKUPS-1:0]            lookup_hit_o,
    output tlb_entry_t [LOOKUPS-1:0]            lookup_entry_o,

    // Probes for the fill targets
    input  logic       [PROBES-1:0][  VPN_W-1:0] probe_vpn_i,
    input  xlate_ctx_t [PROBES-1:0]              probe_ctx_i,
    output logic       [PROBES-1:0][ENTRIES-1:0] probe_match_o,

    // Fills, each with the probe result of its page
    input logic       [WRITES-1:0]              write_valid_i,
    input tlb_entry_t [WRITES-1:0]              write_entry_i,
    input logic       [WRITES-1:0][ENTRIES-1:0] write_match_i,

    // Clears
    input logic   inval_valid_i,
    input inval_t inval_i,
    input logic   bump_valid_i,
    input bump_t  bump_i
);

  logic       [ENTRIES-1:0] valid_q;
  logic       [ENTRIES-1:0] valid_d;
  logic       [ENTRIES-1:0] recent_q;
  logic       [ENTRIES-1:0] recent_d;
  logic       [ENTRIES-1:0] touched_q;
  logic       [ENTRIES-1:0] touched_d;
  tlb_entry_t [ENTRIES-1:0] entry_q;

  // Lowest set bit as a one-hot vector, with a log-depth prefix OR of the bits below
  function automatic logic [ENTRIES-1:0] lowest(logic [ENTRIES-1:0] request);
    logic [ENTRIES-1:0] below;
    below = request << 1;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return request & ~below;
  endfunction

  // Lookup compare and priority select
  logic [LOOKUPS-1:0][ENTRIES-1:0] lookup_match;
  logic [LOOKUPS-1:0][ENTRIES-1:0] lookup_select;

  always_comb begin
    for (int p = 0; p < LOOKUPS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        lookup_match[p][i] = valid_q[i] &&
            entry_match(entry_q[i], lookup_vpn_i[p], lookup_ctx_i[p]);
      end
      lookup_select[p]  = lowest(lookup_match[p]);
      lookup_hit_o[p]   = |lookup_match[p];
      lookup_entry_o[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        lookup_entry_o[p] = lookup_entry_o[p] | (lookup_select[p][i] ? entry_q[i] : '0);
      end
    end
  end

  // Fill targets
  logic [ WRITES-1:0][ENTRIES-1:0] write_match;
  logic [ WRITES-1:0][ENTRIES-1:0] write_target;
  logic [ WRITES-1:0]              write_enable;
  logic [ENTRIES-1:0]              victim_pool;
  logic [ENTRIES-1:0]              victim_rest;
  logic [ENTRIES-1:0]              victim_first;
  logic [ENTRIES-1:0]              victim_second;

  always_comb begin
    for (int r = 0; r < PROBES; r++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        probe_match_o[r][i] = valid_q[i] && entry_match(entry_q[i], probe_vpn_i[r], probe_ctx_i[r]);
      end
    end
  end

  // Two victims from registered state; entries used in the last cycle are not yet in the
  // recency bits, so they are kept out here
  always_comb begin
    victim_pool = ~valid_q;
    if (&valid_q) begin
      victim_pool = ~(recent_q | touched_q);
      if (victim_pool == '0) begin
        victim_pool = ~touched_q;
      end
    end
    victim_first = lowest(victim_pool);
    victim_rest  = victim_pool & ~victim_first;
    if (victim_rest == '0) begin
      victim_rest = ~touched_q & ~victim_first;
    end
    victim_second = lowest(victim_rest);
  end

  // The second fill never takes the first fill's target
  always_comb begin
    write_match     = write_match_i;
    write_enable    = write_valid_i;
    write_target[0] = (|write_match[0]) ? lowest(write_match[0]) : victim_first;
    for (int w = 1; w < WRITES; w++) begin
      logic [ENTRIES-1:0] match_first;
      logic [ENTRIES-1:0] match_second;
      match_first  = lowest(write_match[w]);
      match_second = lowest(write_match[w] & ~match_first);
      if (|(write_match[w] & ~write_target[0])) begin
        write_target[w] = (|(match_first & write_target[0])) ? match_second : match_first;
      end else begin
        write_target[w] = (|(victim_first & write_target[0])) ? victim_second : victim_first;
      end
    end
  end

  // Valid bits and recency
  always_comb begin
    logic [ENTRIES-1:0] clear;
    logic [ENTRIES-1:0] written;
    logic [ENTRIES-1:0] touched;
    logic [ENTRIES-1:0] recent_set;
    clear   = '0;
    written = '0;
    touched = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      clear[i] = (inval_valid_i && inval_match(entry_q[i], inval_i)) ||
          (bump_valid_i && bump_match(entry_q[i], bump_i));
    end
    for (int w = 0; w < WRITES; w++) begin
      if (write_enable[w]) begin
        clear   = clear | write_match[w];
        written = written | write_target[w];
      end
    end
    for (int p = 0; p < LOOKUPS; p++) begin
      if (lookup_touch_i[p]) begin
        touched = touched | lookup_select[p];
      end
    end
    touched_d = touched | written;
    valid_d = (valid_q & ~clear) | written;

    // Recency follows the hits and fills one cycle late to keep it off the fill path
    recent_set = recent_q | touched_q;
    recent_d = (&recent_set) ? touched_q : recent_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      recent_q  <= '0;
      touched_q <= '0;
    end else begin
      valid_q   <= valid_d;
      recent_q  <= recent_d;
      touched_q <= touched_d;
    end
  end

  // Entry payload, written only by fills
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    tlb_entry_t entry_d;
    logic       entry_load;
    always_comb begin
      entry_d    = '0;
      entry_load = 1'b0;
      for (int w = 0; w < WRITES; w++) begin
        if (write_enable[w] && write_target[w][i]) begin
          entry_d    = write_entry_i[w];
          entry_load = 1'b1;
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (entry_load) begin
        entry_q[i] <= entry_d;
      end
    end
  end

endmodule
