// Walk caches: stage-1 non-leaf cache and G-stage leaf cache, in flops
//
// One lookup a cycle, of either cache, is registered on entry, compared against every entry in the
// next cycle and answered from a register one cycle after that. The stage-1 cache gives the host
// page and key index of the deepest table that it holds for the address, the G-stage cache the
// host page of a guest page. An invalidation clears every entry that it could cover, ignoring the
// address. A bump of an enclave clears the stage-1 entries of that requester, the host included,
// so that a table page handed away is never read again through a cached pointer. No bump clears
// the G-stage cache, whose host pages are all checked again when they are used.

module pgo_pwc
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup and answer
    input  logic        ptw_pwc_lookup_valid_i,
    input  pwc_lookup_t ptw_pwc_lookup_i,
    output logic        pwc_ptw_resp_valid_o,
    output pwc_resp_t   pwc_ptw_resp_o,

    // Fills
    input logic          ptw_pwc_s1_fill_valid_i,
    input pwc_s1_entry_t ptw_pwc_s1_fill_i,
    input logic          ptw_pwc_s1_fill_drop_i,
    input logic          ptw_pwc_g_fill_valid_i,
    input pwc_g_entry_t  ptw_pwc_g_fill_i,
    input logic          ptw_pwc_g_fill_drop_i,

    // Bump and invalidation
    input logic   epoch_bump_valid_i,
    input bump_t  epoch_bump_i,
    input logic   sdn_inval_taken_i,
    input inval_t sdn_inval_i
);

  localparam int unsigned S1_W = $clog2(PWC_S1_ENTRIES);
  localparam int unsigned G_W = $clog2(PWC_G_ENTRIES);
  localparam int unsigned TAG_LEVELS = 3;

  pwc_s1_entry_t [PWC_S1_ENTRIES-1:0] s1_entry_q;
  logic          [PWC_S1_ENTRIES-1:0] s1_valid_q;
  logic          [PWC_S1_ENTRIES-1:0] s1_valid_d;
  logic          [          S1_W-1:0] s1_victim_q;
  pwc_g_entry_t  [ PWC_G_ENTRIES-1:0] g_entry_q;
  logic          [ PWC_G_ENTRIES-1:0] g_valid_q;
  logic          [ PWC_G_ENTRIES-1:0] g_valid_d;
  logic          [           G_W-1:0] g_victim_q;

  logic                               lookup_valid_q;
  pwc_lookup_t                        lookup_q;
  logic                               resp_valid_q;
  pwc_resp_t                          resp_q;
  pwc_resp_t                          resp_d;

  // Invalidation matches, wider than asked; they read only the context fields of an entry. A
  // G-stage invalidation also clears the stage-1 entries of its VMID, because those hold the host
  // pages of VS-stage tables.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic s1_inval_match(pwc_s1_entry_t entry, inval_t inval);
    logic vmid_hit;
    logic asid_hit;
    vmid_hit = !inval.vmid_valid || (entry.vmid == inval.vmid);
    asid_hit = !inval.asid_valid || (entry.asid == inval.asid);
    if (inval.g_stage) begin
      return entry.virt && vmid_hit;
    end
    return (entry.virt == inval.virt) && (!inval.virt || vmid_hit) && asid_hit;
  endfunction

  function automatic logic g_inval_match(pwc_g_entry_t entry, inval_t inval);
    return inval.g_stage && (!inval.vmid_valid || (entry.vmid == inval.vmid));
  endfunction

  function automatic logic s1_bump_match(pwc_s1_entry_t entry, bump_t bump);
    return entry.enclave == bump.enclave;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= ptw_pwc_lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ptw_pwc_lookup_valid_i) begin
      lookup_q <= ptw_pwc_lookup_i;
    end
  end

  // Stage-1 compare, deepest level first
  logic [   TAG_LEVELS-1:0][PWC_S1_ENTRIES-1:0] s1_hit;
  logic [PWC_TAG_VPN_W-1:0]                     lookup_tag;

  assign lookup_tag = lookup_q.vpn[PWC_TAG_VPN_LSB+:PWC_TAG_VPN_W];

  always_comb begin
    logic                     context_hit;
    logic [PWC_TAG_VPN_W-1:0] tag_mask;
    s1_hit = '0;
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      context_hit = s1_valid_q[e]
                 && (s1_entry_q[e].enclave == lookup_q.enclave)
                 && (s1_entry_q[e].virt == lookup_q.virt)
                 && (s1_entry_q[e].asid == lookup_q.asid)
                 && (s1_entry_q[e].vmid == lookup_q.vmid)
                 && (s1_entry_q[e].s1_mode == lookup_q.s1_mode)
                 && (s1_entry_q[e].g_mode == lookup_q.g_mode);
      case (s1_entry_q[e].level)
        2'd0:    tag_mask = '1;
        2'd1:    tag_mask = {{(PWC_TAG_VPN_W - VPN_PART_W) {1'b1}}, {VPN_PART_W{1'b0}}};
        default: tag_mask = {{(PWC_TAG_VPN_W - 2 * VPN_PART_W) {1'b1}}, {(2 * VPN_PART_W) {1'b0}}};
      endcase
      for (int unsigned l = 0; l < TAG_LEVELS; l++) begin
        s1_hit[l][e] = context_hit && (s1_entry_q[e].level == LEVEL_W'(l))
                    && (((s1_entry_q[e].vpn ^ lookup_tag) & tag_mask) == '0);
      end
    end
  end

  // The first hit is isolated as a one-hot vector and selected by AND-OR, because a priority
  // chain over every entry followed by an index mux was the longest path of the walkers.
  logic [TAG_LEVELS*PWC_S1_ENTRIES-1:0] s1_hit_flat;
  logic [TAG_LEVELS*PWC_S1_ENTRIES-1:0] s1_first;
  logic [           PWC_S1_ENTRIES-1:0] s1_onehot;
  logic                                 s1_any;

  assign s1_hit_flat = s1_hit;
  assign s1_first    = s1_hit_flat & (~s1_hit_flat + 1'b1);
  assign s1_any      = |s1_hit_flat;

  always_comb begin
    s1_onehot = '0;
    for (int unsigned l = 0; l < TAG_LEVELS; l++) begin
      s1_onehot |= s1_first[l*PWC_S1_ENTRIES+:PWC_S1_ENTRIES];
    end
  end

  // G-stage compare, lowest index first
  logic [PWC_G_ENTRIES-1:0] g_hit;
  logic [PWC_G_ENTRIES-1:0] g_onehot;
  logic                     g_any;

  always_comb begin
    logic [VPN_W-1:0] mask;
    g_hit = '0;
    for (int unsigned e = 0; e < PWC_G_ENTRIES; e++) begin
      mask = size_mask(g_entry_q[e].leaf.size);
      g_hit[e] = g_valid_q[e]
              && (g_entry_q[e].enclave == lookup_q.enclave)
              && (g_entry_q[e].vmid == lookup_q.vmid)
              && (g_entry_q[e].g_mode == lookup_q.g_mode)
              && (((g_entry_q[e].gppn ^ lookup_q.vpn) & ~mask) == '0);
    end
  end

  assign g_onehot = g_hit & (~g_hit + 1'b1);
  assign g_any    = |g_hit;

  // Answer
  pwc_s1_entry_t s1_sel;
  pwc_g_entry_t  g_sel;

  always_comb begin
    s1_sel = '0;
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      s1_sel |= s1_entry_q[e] & {$bits(pwc_s1_entry_t) {s1_onehot[e]}};
    end
    g_sel = '0;
    for (int unsigned e = 0; e < PWC_G_ENTRIES; e++) begin
      g_sel |= g_entry_q[e] & {$bits(pwc_g_entry_t) {g_onehot[e]}};
    end
  end

  always_comb begin
    logic [PPN_W-1:0] page_mask;
    page_mask        = PPN_W'(size_mask(g_sel.leaf.size));

    resp_d           = '0;
    resp_d.walker    = lookup_q.walker;
    resp_d.level     = s1_sel.level;
    resp_d.table_ppn = s1_sel.table_ppn;
    resp_d.key       = s1_sel.key;
    resp_d.is_global = s1_sel.is_global;
    resp_d.leaf      = g_sel.leaf;
    resp_d.leaf.ppn  = (g_sel.leaf.ppn & ~page_mask) | (lookup_q.vpn[PPN_W-1:0] & page_mask);
    resp_d.hit       = (lookup_q.kind == LOOKUP_S1) ? s1_any : g_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      resp_q <= resp_d;
    end
  end

  assign pwc_ptw_resp_valid_o = resp_valid_q;
  assign pwc_ptw_resp_o       = resp_q;

  // Victims: the first free entry, else a rotating pointer
  logic            s1_free_any;
  logic [S1_W-1:0] s1_free;
  logic [S1_W-1:0] s1_victim;
  logic            g_free_any;
  logic [ G_W-1:0] g_free;
  logic [ G_W-1:0] g_victim;

  always_comb begin
    s1_free_any = 1'b0;
    s1_free     = '0;
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      if (!s1_valid_q[e] && !s1_free_any) begin
        s1_free_any = 1'b1;
        s1_free     = S1_W'(e);
      end
    end
    g_free_any = 1'b0;
    g_free     = '0;
    for (int unsigned e = 0; e < PWC_G_ENTRIES; e++) begin
      if (!g_valid_q[e] && !g_free_any) begin
        g_free_any = 1'b1;
        g_free     = G_W'(e);
      end
    end
  end

  assign s1_victim = s1_free_any ? s1_free : s1_victim_q;
  assign g_victim  = g_free_any ? g_free : g_victim_q;

  // Valid bits: fill, then invalidation and bump, which also drop a fill that they cover. A
  // dropped fill still takes its victim's place, left invalid.
  logic s1_fill_cleared;
  logic g_fill_cleared;

  assign s1_fill_cleared = ptw_pwc_s1_fill_drop_i || (sdn_inval_taken_i && s1_inval_match(
      ptw_pwc_s1_fill_i, sdn_inval_i
  )) || (epoch_bump_valid_i && s1_bump_match(
      ptw_pwc_s1_fill_i, epoch_bump_i
  ));
  assign g_fill_cleared = ptw_pwc_g_fill_drop_i || (sdn_inval_taken_i && g_inval_match(
      ptw_pwc_g_fill_i, sdn_inval_i
  ));

  always_comb begin
    s1_valid_d = s1_valid_q;
    g_valid_d  = g_valid_q;
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      if ((sdn_inval_taken_i && s1_inval_match(
              s1_entry_q[e], sdn_inval_i
          )) || (epoch_bump_valid_i && s1_bump_match(
              s1_entry_q[e], epoch_bump_i
          ))) begin
        s1_valid_d[e] = 1'b0;
      end
    end
    for (int unsigned e = 0; e < PWC_G_ENTRIES; e++) begin
      if (sdn_inval_taken_i && g_inval_match(g_entry_q[e], sdn_inval_i)) begin
        g_valid_d[e] = 1'b0;
      end
    end
    if (ptw_pwc_s1_fill_valid_i) begin
      s1_valid_d[s1_victim] = !s1_fill_cleared;
    end
    if (ptw_pwc_g_fill_valid_i) begin
      g_valid_d[g_victim] = !g_fill_cleared;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= '0;
      g_valid_q   <= '0;
      s1_victim_q <= '0;
      g_victim_q  <= '0;
    end else begin
      s1_valid_q <= s1_valid_d;
      g_valid_q  <= g_valid_d;
      if (ptw_pwc_s1_fill_valid_i && !s1_free_any) begin
        s1_victim_q <= s1_victim_q + 1'b1;
      end
      if (ptw_pwc_g_fill_valid_i && !g_free_any) begin
        g_victim_q <= g_victim_q + 1'b1;
      end
    end
  end

  logic unused_tags;

  assign unused_tags = ^{s1_sel.enclave, s1_sel.virt, s1_sel.asid, s1_sel.vmid, s1_sel.s1_mode,
                         s1_sel.g_mode, s1_sel.vpn, g_sel.enclave, g_sel.vmid, g_sel.g_mode,
                         g_sel.gppn};

  // Entry contents
  always_ff @(posedge clk_i) begin
    if (ptw_pwc_s1_fill_valid_i) begin
      s1_entry_q[s1_victim] <= ptw_pwc_s1_fill_i;
    end
    if (ptw_pwc_g_fill_valid_i) begin
      g_entry_q[g_victim] <= ptw_pwc_g_fill_i;
    end
  end

endmodule
