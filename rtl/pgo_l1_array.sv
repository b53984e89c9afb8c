// Fully associative first-level TLB array
//
// Every lookup port compares its page with all entries and keeps only the lowest-index match,
// so overlapping entries left behind by a partial fence never mix. The L2 hits of this cycle,
// which are written at its end, are compared beside the entries and rank after them. The
// context part of the compare and the permission check of each entry are ready before the
// request arrives. Fills first clear every entry that already hits their page in their
// context, as the probe registers hold it, and then take the lowest such entry, or else the
// not-recently-used victim.
// Invalidations and bumps clear their matching entries at the end of the cycle they are taken.

module pgo_l1_array
  import pgo_pkg::*;
#(
    parameter int unsigned ENTRIES  = 32,
    parameter int unsigned LOOKUPS  = 1,
    parameter int unsigned WRITES   = 1,
    parameter int unsigned PROBES   = 1,
    parameter int unsigned ARRIVALS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Context registers of the port
    input csr_state_t csr_i,

    // Lookups
    input  logic       [LOOKUPS-1:0][VPN_W-1:0] lookup_vpn_i,
    input  xlate_ctx_t [LOOKUPS-1:0]            lookup_ctx_i,
    input  access_e    [LOOKUPS-1:0]            lookup_access_i,
    input  logic       [LOOKUPS-1:0]            lookup_hlvx_i,
    input  logic       [LOOKUPS-1:0]            lookup_touch_i,
    output logic       [LOOKUPS-1:0]            lookup_hit_o,
    output logic       [LOOKUPS-1:0]            lookup_pass_o,
    output tlb_entry_t [LOOKUPS-1:0]            lookup_entry_o,

    // Entries written at the end of this cycle: the L2 hits and the waiting walk fill
    input logic       [ARRIVALS-1:0] arrive_valid_i,
    input tlb_entry_t [ARRIVALS-1:0] arrive_entry_i,

    // Probes for the fill targets, registered: the page given in one cycle is matched
    // against the array as it stands in the next
    input logic       [PROBES-1:0]            probe_load_i,
    input logic       [PROBES-1:0][VPN_W-1:0] probe_vpn_i,
    input xlate_ctx_t [PROBES-1:0]            probe_ctx_i,

    // Fills, each with the probe result of its page. A fill that loads its target but is not
    // valid leaves that entry invalid.
    input logic       [WRITES-1:0]             write_load_i,
    input logic       [WRITES-1:0]             write_valid_i,
    input tlb_entry_t [WRITES-1:0]             write_entry_i,
    input logic       [WRITES-1:0][PROBES-1:0] write_source_i,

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

  // Context fields that decide a match
  typedef struct packed {
    logic [ENCLAVE_W-1:0] enclave;
    s1_mode_e             satp_mode;
    logic [ASID_W-1:0]    satp_asid;
    s1_mode_e             vsatp_mode;
    logic [ASID_W-1:0]    vsatp_asid;
    g_mode_e              hgatp_mode;
    logic [VMID_W-1:0]    hgatp_vmid;
  } match_key_t;

  // These functions take whole structs and read only the fields a match needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic match_key_t key_of(csr_state_t csr);
    match_key_t key;
    key.enclave    = csr.enclave;
    key.satp_mode  = csr.satp_mode;
    key.satp_asid  = csr.satp_asid;
    key.vsatp_mode = csr.vsatp_mode;
    key.vsatp_asid = csr.vsatp_asid;
    key.hgatp_mode = csr.hgatp_mode;
    key.hgatp_vmid = csr.hgatp_vmid;
    return key;
  endfunction

  // The two halves of entry_match: context fields, and page number under the entry's size
  function automatic logic context_match(tlb_entry_t entry, xlate_ctx_t ctx);
    return (entry.enclave == ctx.enclave)
        && (entry.virt == ctx.virt)
        && (entry.s1_bare == (ctx.s1_mode == S1_BARE))
        && (entry.g_bare == (ctx.g_mode == G_BARE))
        && (!ctx.virt || (entry.vmid == ctx.vmid))
        && (entry.is_global || (entry.asid == ctx.asid));
  endfunction

  function automatic logic page_match(tlb_entry_t entry, logic [VPN_W-1:0] vpn);
    logic [VPN_W-1:0] mask;
    mask = size_mask(entry.size);
    return (entry.vpn & ~mask) == (vpn & ~mask);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-entry context match for both values of virt, from this cycle's context registers and
  // next cycle's entries. A lookup in the cycle after a context change finds no entry and
  // misses, because these bits still follow the old context.
  logic       [ENTRIES-1:0][1:0] context_q;
  logic       [ENTRIES-1:0][1:0] context_d;
  logic       [ WRITES-1:0][1:0] context_write;
  match_key_t                    key_q;
  logic                          context_stale;
  logic       [ENTRIES-1:0]      entry_load;
  logic       [ENTRIES-1:0][1:0] entry_context;

  assign context_stale = key_of(csr_i) != key_q;

  // The fill data is compared before its target is known, so the target only selects
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      for (int v = 0; v < 2; v++) begin
        context_write[w][v] = context_match(write_entry_i[w], make_ctx(csr_i, v[0], PRIV_S));
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      for (int v = 0; v < 2; v++) begin
        context_d[i][v] = entry_load[i] ? entry_context[i][v] :
            context_match(entry_q[i], make_ctx(csr_i, v[0], PRIV_S));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else begin
      key_q <= key_of(csr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    context_q <= context_d;
  end

  // Lookup compare, priority select and permission of the selected entry
  logic [LOOKUPS-1:0][ENTRIES-1:0] lookup_match;
  logic [LOOKUPS-1:0][ENTRIES-1:0] lookup_select;
  logic [LOOKUPS-1:0][ENTRIES-1:0] lookup_allowed;

  // A context change gates the hit and pass flags only, to keep the key compare off the
  // per-entry fan-out. The select is then unused in that cycle.
  always_comb begin
    for (int p = 0; p < LOOKUPS; p++) begin
      logic [ARRIVALS-1:0] arrive_match;
      logic [ARRIVALS-1:0] arrive_allowed;
      logic [ARRIVALS-1:0] arrive_select;
      logic                array_hit;
      for (int i = 0; i < ENTRIES; i++) begin
        lookup_match[p][i] = valid_q[i] && context_q[i][lookup_ctx_i[p].virt] &&
            page_match(entry_q[i], lookup_vpn_i[p]);
        lookup_allowed[p][i] = entry_check(entry_q[i], lookup_access_i[p], lookup_hlvx_i[p],
                                           lookup_ctx_i[p]) == WALK_LEAF;
      end
      for (int a = 0; a < ARRIVALS; a++) begin
        arrive_match[a] = arrive_valid_i[a] &&
            entry_match(arrive_entry_i[a], lookup_vpn_i[p], lookup_ctx_i[p]);
        arrive_allowed[a] = entry_check(arrive_entry_i[a], lookup_access_i[p], lookup_hlvx_i[p],
                                        lookup_ctx_i[p]) == WALK_LEAF;
      end
      array_hit         = |lookup_match[p];
      arrive_select     = arrive_match & (~arrive_match + ARRIVALS'(1));
      lookup_select[p]  = lowest(lookup_match[p]);
      lookup_hit_o[p]   = !context_stale && (array_hit || (|arrive_match));
      lookup_entry_o[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        lookup_entry_o[p] = lookup_entry_o[p] | (lookup_select[p][i] ? entry_q[i] : '0);
      end
      if (array_hit) begin
        lookup_pass_o[p] = !context_stale && (|(lookup_select[p] & lookup_allowed[p]));
      end else begin
        lookup_pass_o[p] = !context_stale && (|(arrive_select & arrive_allowed));
        for (int a = 0; a < ARRIVALS; a++) begin
          lookup_entry_o[p] = lookup_entry_o[p] | (arrive_select[a] ? arrive_entry_i[a] : '0);
        end
      end
    end
  end

  // Fill targets
  logic [ PROBES-1:0][ENTRIES-1:0] probe_d;
  logic [ WRITES-1:0][ENTRIES-1:0] write_match;
  logic [ WRITES-1:0][ENTRIES-1:0] write_target;
  logic [ WRITES-1:0]              write_enable;
  logic [ENTRIES-1:0]              victim_first;
  logic [ENTRIES-1:0]              victim_second;

  logic [ PROBES-1:0][ENTRIES-1:0] probe_q;


  // Two victims, chosen a cycle ahead from registered state and held in registers, so that
  // the fill targets wait only for the probe results. Entries used in the last cycle are not
  // yet in the recency bits. The victims held now are kept out of the next choice only in a
  // cycle with a fill, which may write them. Excluding them in every cycle would make the
  // choice alternate when two entries are free, and a fill in the other phase would then evict
  // a valid entry. The first and second choice of each of the three pools
  // (free, not recent, not just used) are found side by side and selected afterwards.
  logic [ENTRIES-1:0]              victim_first_q;
  logic [ENTRIES-1:0]              victim_second_q;
  logic [ENTRIES-1:0]              victim_first_d;
  logic [ENTRIES-1:0]              victim_second_d;

  // Lowest and second-lowest set bits, both from one log-depth prefix that counts the bits
  // below each position up to two
  function automatic logic [1:0][ENTRIES-1:0] lowest_two(logic [ENTRIES-1:0] request);
    logic [ENTRIES-1:0] below_one;
    logic [ENTRIES-1:0] below_two;
    logic [1:0][ENTRIES-1:0] result;
    below_one = request << 1;
    below_two = '0;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      below_two = below_two | (below_two << step) | (below_one & (below_one << step));
      below_one = below_one | (below_one << step);
    end
    result[0] = request & ~below_one;
    result[1] = request & below_one & ~below_two;
    return result;
  endfunction

  always_comb begin
    logic [ENTRIES-1:0] held;
    logic [ENTRIES-1:0] free_pool;
    logic [ENTRIES-1:0] old_pool;
    logic [ENTRIES-1:0] idle_pool;
    logic [1:0][ENTRIES-1:0] free_pick;
    logic [1:0][ENTRIES-1:0] old_pick;
    logic [1:0][ENTRIES-1:0] idle_pick;
    logic [ENTRIES-1:0] free_second;
    logic [ENTRIES-1:0] old_second;
    held      = (|write_load_i) ? (victim_first_q | victim_second_q) : '0;
    free_pool = ~valid_q & ~held;
    old_pool  = ~(recent_q | touched_q | held);
    idle_pool = ~(touched_q | held);
    free_pick = lowest_two(free_pool);
    old_pick  = lowest_two(old_pool);
    idle_pick = lowest_two(idle_pool);

    // A pool with a single entry takes its second victim from the idle pool
    if (|free_pick[1]) begin
      free_second = free_pick[1];
    end else if (|(idle_pick[0] & free_pick[0])) begin
      free_second = idle_pick[1];
    end else begin
      free_second = idle_pick[0];
    end
    if (|old_pick[1]) begin
      old_second = old_pick[1];
    end else if (|(idle_pick[0] & old_pick[0])) begin
      old_second = idle_pick[1];
    end else begin
      old_second = idle_pick[0];
    end

    if (|free_pool) begin
      victim_first_d  = free_pick[0];
      victim_second_d = free_second;
    end else if (|old_pool) begin
      victim_first_d  = old_pick[0];
      victim_second_d = old_second;
    end else begin
      victim_first_d  = idle_pick[0];
      victim_second_d = idle_pick[1];
    end
  end

  // Any two distinct entries serve after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_first_q  <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      victim_second_q <= {{(ENTRIES - 2) {1'b0}}, 2'b10};
    end else begin
      victim_first_q  <= victim_first_d;
      victim_second_q <= victim_second_d;
    end
  end

  assign victim_first  = victim_first_q;
  assign victim_second = victim_second_q;

  // The targets of every choice of probe per fill are found from registered state, and the
  // probe that each fill takes only selects among them. Choice PROBES stands for a fill
  // without a probe. The second fill never takes the first fill's target.
  localparam int unsigned CHOICES = PROBES + 1;

  logic [CHOICES-1:0][ENTRIES-1:0] choice_match;
  logic [CHOICES-1:0][ENTRIES-1:0] first_target;
  logic [CHOICES-1:0][CHOICES-1:0][ENTRIES-1:0] later_target;

  always_comb begin
    for (int r = 0; r < CHOICES; r++) begin
      choice_match[r] = (r < PROBES) ? probe_q[r] : '0;
      first_target[r] = (|choice_match[r]) ? lowest(choice_match[r]) : victim_first;
    end
    for (int r = 0; r < CHOICES; r++) begin
      logic [1:0][ENTRIES-1:0] match_pick;
      match_pick = lowest_two(choice_match[r]);
      for (int f = 0; f < CHOICES; f++) begin
        if (|(choice_match[r] & ~first_target[f])) begin
          later_target[f][r] = (|(match_pick[0] & first_target[f])) ? match_pick[1] : match_pick[0];
        end else begin
          later_target[f][r] = (|(victim_first & first_target[f])) ? victim_second : victim_first;
        end
      end
    end
  end

  always_comb begin
    logic [WRITES-1:0][CHOICES-1:0] choice;
    write_enable = write_valid_i;
    for (int w = 0; w < WRITES; w++) begin
      choice[w]      = {~(|write_source_i[w]), write_source_i[w]};
      write_match[w] = '0;
      for (int r = 0; r < PROBES; r++) begin
        write_match[w] = write_match[w] | (write_source_i[w][r] ? probe_q[r] : '0);
      end
    end
    write_target[0] = '0;
    for (int f = 0; f < CHOICES; f++) begin
      write_target[0] = write_target[0] | (choice[0][f] ? first_target[f] : '0);
    end
    for (int w = 1; w < WRITES; w++) begin
      write_target[w] = '0;
      for (int f = 0; f < CHOICES; f++) begin
        for (int r = 0; r < CHOICES; r++) begin
          write_target[w] = write_target[w]
              | ((choice[0][f] && choice[w][r]) ? later_target[f][r] : '0);
        end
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
      end else if (write_load_i[w]) begin
        clear = clear | write_target[w];
      end
    end
    for (int p = 0; p < LOOKUPS; p++) begin
      if (lookup_touch_i[p]) begin
        touched = touched | lookup_select[p];
      end
    end
    touched_d = touched | written;
    valid_d   = (valid_q & ~clear) | written;

    // Probe registers follow this cycle's clears and fills
    for (int r = 0; r < PROBES; r++) begin
      logic [ENTRIES-1:0] base;
      logic [ENTRIES-1:0] filled;
      for (int i = 0; i < ENTRIES; i++) begin
        base[i] = probe_load_i[r] ?
            (valid_q[i] && entry_match(entry_q[i], probe_vpn_i[r], probe_ctx_i[r])) : probe_q[r][i];
      end
      filled = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (write_enable[w] && entry_match(write_entry_i[w], probe_vpn_i[r], probe_ctx_i[r])) begin
          filled = filled | write_target[w];
        end
      end
      probe_d[r] = (base & ~clear & ~written) | filled;
    end

    // Recency follows the hits and fills one cycle late to keep it off the fill path
    recent_set = recent_q | touched_q;
    recent_d   = (&recent_set) ? touched_q : recent_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      recent_q  <= '0;
      touched_q <= '0;
      probe_q   <= '0;
    end else begin
      valid_q   <= valid_d;
      recent_q  <= recent_d;
      touched_q <= touched_d;
      probe_q   <= probe_d;
    end
  end

  // Entry payload, written only by fills
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    tlb_entry_t entry_d;
    always_comb begin
      entry_d          = '0;
      entry_load[i]    = 1'b0;
      entry_context[i] = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (write_load_i[w] && write_target[w][i]) begin
          entry_d          = write_entry_i[w];
          entry_load[i]    = 1'b1;
          entry_context[i] = context_write[w];
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (entry_load[i]) begin
        entry_q[i] <= entry_d;
      end
    end
  end

endmodule
