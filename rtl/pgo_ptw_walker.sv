// One nested page-table walker
//
// A walk starts with a stage-1 walk cache lookup and then reads the remaining stage-1 levels. Each
// stage-1 table page is translated by pgo_ptw_gstage, checked as owned by the requester, and then
// read with the key index from that check. The final guest page is translated the same way, and the
// walk is handed to its completion slot. A walk made stale by a covering invalidation or bump waits
// for the answer it has outstanding and starts again from the walk cache lookup. Staleness reaches
// only state and valid bits, never a data select: a walk that goes stale in its handover cycle is
// handed over marked stale, and a stale walk's fill is dropped by the walk cache.

module pgo_ptw_walker
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk start
    input  logic      ptw_walker_start_valid_i,
    input  walk_req_t ptw_walker_start_req_i,
    output logic      walker_ptw_idle_o,
    input  logic      ptw_walker_stale_i,
    output logic      walker_ptw_stale_o,

    // Walk caches
    output logic          walker_pwc_lookup_valid_o,
    output pwc_lookup_t   walker_pwc_lookup_o,
    input  logic          pwc_walker_lookup_grant_i,
    input  logic          pwc_walker_resp_valid_i,
    input  pwc_resp_t     pwc_walker_resp_i,
    output logic          walker_pwc_s1_fill_valid_o,
    output pwc_s1_entry_t walker_pwc_s1_fill_o,
    output logic          walker_pwc_g_fill_valid_o,
    output pwc_g_entry_t  walker_pwc_g_fill_o,

    // Ownership checks
    output logic      walker_own_req_valid_o,
    output own_req_t  walker_own_req_o,
    input  logic      own_walker_req_grant_i,
    input  logic      own_walker_resp_valid_i,
    input  own_resp_t own_walker_resp_i,

    // PTE reads
    output logic       walker_read_valid_o,
    output read_req_t  walker_read_o,
    input  logic       read_walker_grant_i,
    input  logic       read_walker_resp_valid_i,
    input  read_resp_t read_walker_resp_i,

    // Handover to the completion slot
    output logic      walker_slot_valid_o,
    output handover_t walker_slot_o
);

  typedef enum logic [3:0] {
    WALK_IDLE      = 4'd0,
    WALK_START     = 4'd1,
    S1_LOOKUP      = 4'd2,
    S1_LOOKUP_WAIT = 4'd3,
    S1_TABLE       = 4'd4,
    S1_CHECK       = 4'd5,
    S1_CHECK_WAIT  = 4'd6,
    S1_READ        = 4'd7,
    S1_READ_WAIT   = 4'd8,
    S1_DECODE      = 4'd9,
    G_TRANSLATE    = 4'd10,
    WALK_HANDOVER  = 4'd11
  } walker_state_e;

  walker_state_e                   state_q;
  walker_state_e                   state_d;
  logic                            stale_q;
  logic                            stale_d;
  walk_req_t                       req_q;
  walk_req_t                       req_d;
  logic          [    LEVEL_W-1:0] s1_level_q;
  logic          [    LEVEL_W-1:0] s1_level_d;
  logic          [  PTE_PPN_W-1:0] s1_table_q;
  logic          [  PTE_PPN_W-1:0] s1_table_d;
  logic          [      PPN_W-1:0] s1_host_q;
  logic          [      PPN_W-1:0] s1_host_d;
  logic          [      KEY_W-1:0] s1_key_q;
  logic          [      KEY_W-1:0] s1_key_d;
  logic                            s1_global_q;
  logic                            s1_global_d;
  pte_t                            pte_q;
  pte_t                            pte_d;
  logic                            g_final_q;
  logic                            g_final_d;
  logic                            s1_reached_q;
  logic                            s1_reached_d;
  s1_leaf_t                        s1_leaf_q;
  s1_leaf_t                        s1_leaf_d;
  logic                            g_reached_q;
  logic                            g_reached_d;
  g_leaf_t                         g_leaf_q;
  g_leaf_t                         g_leaf_d;
  logic          [      VPN_W-1:0] gppn_q;
  logic          [      VPN_W-1:0] gppn_d;
  logic                            fault_q;
  logic                            fault_d;
  walk_fault_t                     fault_info_q;
  walk_fault_t                     fault_info_d;

  xlate_ctx_t                      ctx;
  logic                            stale_seen;
  logic          [    LEVEL_W-1:0] s1_top;
  logic          [    LEVEL_W-1:0] g_top;
  logic          [PTE_INDEX_W-1:0] s1_index;
  logic          [      GPA_W-1:0] s1_pte_gpa;
  pte_kind_e                       pte_kind;
  logic          [  PTE_PPN_W-1:0] s1_output;
  s1_leaf_t                        s1_bare_leaf;
  g_leaf_t                         g_bare_leaf;

  // Nested G-stage translation
  logic                            gstage_start;
  logic          [      GPA_W-1:0] gstage_target;
  logic                            gstage_done;
  logic                            gstage_fault;
  walk_fault_t                     gstage_fault_info;
  logic                            gstage_leaf_found;
  g_leaf_t                         gstage_leaf;
  logic                            gstage_lookup_valid;
  pwc_lookup_t                     gstage_lookup;
  logic                            gstage_own_valid;
  own_req_t                        gstage_own_req;
  logic                            gstage_read_valid;
  read_req_t                       gstage_read;

  assign ctx        = req_q.ctx;
  assign stale_seen = stale_q || ptw_walker_stale_i;
  assign s1_top     = s1_top_level(ctx.s1_mode);
  assign g_top      = g_top_level(ctx.g_mode);

  // Table index of the current stage-1 level, and the guest address of its PTE
  always_comb begin
    case (s1_level_q)
      2'd0:    s1_index = req_q.vpn[0+:PTE_INDEX_W];
      2'd1:    s1_index = req_q.vpn[9+:PTE_INDEX_W];
      2'd2:    s1_index = req_q.vpn[18+:PTE_INDEX_W];
      default: s1_index = req_q.vpn[27+:PTE_INDEX_W];
    endcase
  end

  assign s1_pte_gpa = {s1_table_q[VPN_W-1:0], s1_index, 3'b000};
  assign pte_kind   = pte_decode(pte_q, s1_level_q, 1'b0, ctx.pbmte_s1);
  assign s1_output  = leaf_ppn(pte_q, s1_level_q, PTE_PPN_W'(req_q.vpn));

  always_comb begin
    s1_bare_leaf         = '0;
    s1_bare_leaf.size    = SIZE_4K;
    s1_bare_leaf.read    = 1'b1;
    s1_bare_leaf.write   = 1'b1;
    s1_bare_leaf.execute = 1'b1;
    s1_bare_leaf.user    = 1'b1;
    s1_bare_leaf.dirty   = 1'b1;
    g_bare_leaf          = '0;
    g_bare_leaf.size     = SIZE_512G;
    g_bare_leaf.read     = 1'b1;
    g_bare_leaf.write    = 1'b1;
    g_bare_leaf.execute  = 1'b1;
    g_bare_leaf.dirty    = 1'b1;
  end

  // A passed check of a table below the root fills the stage-1 cache, stale or not
  assign walker_pwc_s1_fill_valid_o = (state_q == S1_CHECK_WAIT) && own_walker_resp_valid_i
                                   && !own_walker_resp_i.error
                                   && own_table_ok(
      own_walker_resp_i.entry, CHECK_S1_TABLE, ctx.enclave
  ) && (s1_level_q != s1_top);
  assign walker_ptw_stale_o = stale_seen;

  // Walk state machine
  always_comb begin
    state_d       = state_q;
    stale_d       = stale_seen && (state_q != WALK_IDLE);
    req_d         = req_q;
    s1_level_d    = s1_level_q;
    s1_table_d    = s1_table_q;
    s1_host_d     = s1_host_q;
    s1_key_d      = s1_key_q;
    s1_global_d   = s1_global_q;
    pte_d         = pte_q;
    g_final_d     = g_final_q;
    s1_reached_d  = s1_reached_q;
    s1_leaf_d     = s1_leaf_q;
    g_reached_d   = g_reached_q;
    g_leaf_d      = g_leaf_q;
    gppn_d        = gppn_q;
    fault_d       = fault_q;
    fault_info_d  = fault_info_q;

    gstage_start  = 1'b0;
    gstage_target = {req_q.vpn, {OFFSET_W{1'b0}}};

    case (state_q)
      WALK_IDLE: begin
        if (ptw_walker_start_valid_i) begin
          req_d   = ptw_walker_start_req_i;
          state_d = WALK_START;
        end
      end

      // Requests reach us in range for their mode, so only the stages remain to be chosen
      WALK_START: begin
        stale_d      = 1'b0;
        fault_d      = 1'b0;
        s1_reached_d = ctx.s1_mode == S1_BARE;
        s1_leaf_d    = s1_bare_leaf;
        g_reached_d  = ctx.g_mode == G_BARE;
        g_leaf_d     = g_bare_leaf;
        gppn_d       = req_q.vpn;
        if (ctx.s1_mode != S1_BARE) begin
          state_d = S1_LOOKUP;
        end else if (ctx.g_mode == G_BARE) begin
          g_leaf_d.ppn = req_q.vpn[PPN_W-1:0];
          state_d      = WALK_HANDOVER;
        end else begin
          g_final_d    = 1'b1;
          gstage_start = 1'b1;
          state_d      = G_TRANSLATE;
        end
      end

      // Stage-1 walk cache
      S1_LOOKUP: begin
        if (pwc_walker_lookup_grant_i) begin
          state_d = S1_LOOKUP_WAIT;
        end
      end

      S1_LOOKUP_WAIT: begin
        if (pwc_walker_resp_valid_i) begin
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (pwc_walker_resp_i.hit) begin
            s1_level_d  = pwc_walker_resp_i.level;
            s1_host_d   = pwc_walker_resp_i.table_ppn;
            s1_key_d    = pwc_walker_resp_i.key;
            s1_global_d = pwc_walker_resp_i.is_global;
            state_d     = S1_READ;
          end else begin
            s1_level_d  = s1_top;
            s1_table_d  = ctx.s1_root;
            s1_global_d = 1'b0;
            state_d     = S1_TABLE;
          end
        end
      end

      // Host page of a stage-1 table
      S1_TABLE: begin
        if (stale_seen) begin
          state_d = WALK_START;
        end else if (ctx.g_mode == G_BARE) begin
          s1_host_d = s1_table_q[PPN_W-1:0];
          if (s1_table_q[PTE_PPN_W-1:PPN_W] != '0) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(WALK_ACCESS_FAULT, 1'b0, 1'b0, 1'b0, s1_level_q, '0,
                                      s1_table_q[PPN_W-1:0]);
            state_d = WALK_HANDOVER;
          end else begin
            state_d = S1_CHECK;
          end
        end else begin
          g_final_d     = 1'b0;
          gstage_target = s1_pte_gpa;
          if (gppn_too_wide(s1_table_q[PTE_PPN_W-1:29], ctx.g_mode)) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(WALK_GUEST_FAULT, 1'b1, 1'b0, 1'b1, g_top, s1_pte_gpa, '0);
            state_d = WALK_HANDOVER;
          end else begin
            gstage_start = 1'b1;
            state_d      = G_TRANSLATE;
          end
        end
      end

      // Ownership of a stage-1 table page; a denial reports the guest address of the PTE
      S1_CHECK: begin
        if (own_walker_req_grant_i) begin
          state_d = S1_CHECK_WAIT;
        end
      end

      S1_CHECK_WAIT: begin
        if (own_walker_resp_valid_i) begin
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (own_walker_resp_i.error || !own_table_ok(
                  own_walker_resp_i.entry, CHECK_S1_TABLE, ctx.enclave
              )) begin
            fault_d = 1'b1;
            fault_info_d =
                denial(1'b0, 1'b0, s1_level_q, s1_pte_gpa, s1_host_q, own_walker_resp_i.entry);
            state_d = WALK_HANDOVER;
          end else begin
            s1_key_d = own_walker_resp_i.entry.key;
            state_d  = S1_READ;
          end
        end
      end

      // Stage-1 PTE
      S1_READ: begin
        if (read_walker_grant_i) begin
          state_d = S1_READ_WAIT;
        end
      end

      S1_READ_WAIT: begin
        if (read_walker_resp_valid_i) begin
          pte_d = read_walker_resp_i.data;
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (read_walker_resp_i.error) begin
            fault_d = 1'b1;
            fault_info_d =
                make_fault(WALK_ACCESS_FAULT, 1'b0, 1'b0, 1'b0, s1_level_q, '0, s1_host_q);
            state_d = WALK_HANDOVER;
          end else begin
            state_d = S1_DECODE;
          end
        end
      end

      S1_DECODE: begin
        if (stale_seen) begin
          state_d = WALK_START;
        end else if (pte_kind == PTE_POINTER) begin
          s1_level_d  = s1_level_q - 1'b1;
          s1_table_d  = pte_q.ppn;
          s1_global_d = s1_global_q || pte_q.is_global;
          state_d     = S1_TABLE;
        end else if (pte_kind == PTE_LEAF) begin
          s1_reached_d        = 1'b1;
          s1_leaf_d.size      = leaf_size(pte_q, s1_level_q);
          s1_leaf_d.level     = s1_level_q;
          s1_leaf_d.read      = pte_q.read;
          s1_leaf_d.write     = pte_q.write;
          s1_leaf_d.execute   = pte_q.execute;
          s1_leaf_d.user      = pte_q.user;
          s1_leaf_d.dirty     = pte_q.dirty;
          s1_leaf_d.is_global = s1_global_q || pte_q.is_global;
          s1_leaf_d.pbmt      = pte_q.pbmt;
          gppn_d              = s1_output[VPN_W-1:0];
          g_leaf_d.ppn        = s1_output[PPN_W-1:0];
          gstage_target       = {s1_output[VPN_W-1:0], {OFFSET_W{1'b0}}};
          if (ctx.g_mode == G_BARE) begin
            if (s1_output[PTE_PPN_W-1:PPN_W] != '0) begin
              fault_d = 1'b1;
              fault_info_d =
                  make_fault(WALK_ACCESS_FAULT, 1'b0, 1'b0, 1'b0, s1_level_q, '0, s1_host_q);
            end
            state_d = WALK_HANDOVER;
          end else if (gppn_too_wide(s1_output[PTE_PPN_W-1:29], ctx.g_mode)) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(
              WALK_GUEST_FAULT,
              1'b0,
              1'b0,
              1'b1,
              g_top,
              {
                s1_output[VPN_W-1:0], {OFFSET_W{1'b0}}
              },
              '0
            );
            state_d = WALK_HANDOVER;
          end else begin
            g_final_d    = 1'b1;
            gstage_start = 1'b1;
            state_d      = G_TRANSLATE;
          end
        end else begin
          fault_d      = 1'b1;
          fault_info_d = make_fault(WALK_PAGE_FAULT, 1'b0, 1'b0, 1'b0, s1_level_q, '0, s1_host_q);
          state_d      = WALK_HANDOVER;
        end
      end

      // G-stage translation of a table page or of the final guest page
      G_TRANSLATE: begin
        if (gstage_done) begin
          if (gstage_leaf_found) begin
            g_reached_d = g_final_q;
            g_leaf_d    = gstage_leaf;
          end
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (gstage_fault) begin
            fault_d      = 1'b1;
            fault_info_d = gstage_fault_info;
            state_d      = WALK_HANDOVER;
          end else if (g_final_q) begin
            state_d = WALK_HANDOVER;
          end else begin
            s1_host_d = gstage_leaf.ppn;
            state_d   = S1_CHECK;
          end
        end
      end

      WALK_HANDOVER: begin
        state_d = WALK_IDLE;
      end

      default: begin
        state_d = WALK_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      stale_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      fault_q <= fault_d;
    end
  end

  // Walk context, written only while a walk is in progress
  logic walk_enable;

  assign walk_enable = (state_q != WALK_IDLE) || ptw_walker_start_valid_i;

  always_ff @(posedge clk_i) begin
    if (walk_enable) begin
      req_q        <= req_d;
      s1_level_q   <= s1_level_d;
      s1_table_q   <= s1_table_d;
      s1_host_q    <= s1_host_d;
      s1_key_q     <= s1_key_d;
      s1_global_q  <= s1_global_d;
      pte_q        <= pte_d;
      g_final_q    <= g_final_d;
      s1_reached_q <= s1_reached_d;
      s1_leaf_q    <= s1_leaf_d;
      g_reached_q  <= g_reached_d;
      g_leaf_q     <= g_leaf_d;
      gppn_q       <= gppn_d;
      fault_info_q <= fault_info_d;
    end
  end

  pgo_ptw_gstage #(
      .INDEX(INDEX)
  ) u_gstage (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .walker_gstage_start_i     (gstage_start),
      .walker_gstage_final_i     (g_final_d),
      .walker_gstage_target_i    (gstage_target),
      .walker_gstage_ctx_i       (ctx),
      .walker_gstage_stale_i     (stale_seen),
      .gstage_walker_done_o      (gstage_done),
      .gstage_walker_fault_o     (gstage_fault),
      .gstage_walker_fault_info_o(gstage_fault_info),
      .gstage_walker_leaf_found_o(gstage_leaf_found),
      .gstage_walker_leaf_o      (gstage_leaf),
      .gstage_pwc_lookup_valid_o (gstage_lookup_valid),
      .gstage_pwc_lookup_o       (gstage_lookup),
      .pwc_gstage_lookup_grant_i (pwc_walker_lookup_grant_i),
      .pwc_gstage_resp_valid_i   (pwc_walker_resp_valid_i),
      .pwc_gstage_resp_i         (pwc_walker_resp_i),
      .gstage_pwc_fill_valid_o   (walker_pwc_g_fill_valid_o),
      .gstage_pwc_fill_o         (walker_pwc_g_fill_o),
      .gstage_own_req_valid_o    (gstage_own_valid),
      .gstage_own_req_o          (gstage_own_req),
      .own_gstage_req_grant_i    (own_walker_req_grant_i),
      .own_gstage_resp_valid_i   (own_walker_resp_valid_i),
      .own_gstage_resp_i         (own_walker_resp_i),
      .gstage_read_valid_o       (gstage_read_valid),
      .gstage_read_o             (gstage_read),
      .read_gstage_grant_i       (read_walker_grant_i),
      .read_gstage_resp_valid_i  (read_walker_resp_valid_i),
      .read_gstage_resp_i        (read_walker_resp_i)
  );

  // Requests; the stage-1 and G-stage parts never ask at the same time
  assign walker_ptw_idle_o = state_q == WALK_IDLE;

  assign walker_pwc_lookup_valid_o = (state_q == S1_LOOKUP) || gstage_lookup_valid;

  always_comb begin
    walker_pwc_lookup_o = gstage_lookup;
    if (state_q == S1_LOOKUP) begin
      walker_pwc_lookup_o.kind = LOOKUP_S1;
      walker_pwc_lookup_o.vpn  = req_q.vpn;
    end
  end

  always_comb begin
    walker_pwc_s1_fill_o           = '0;
    walker_pwc_s1_fill_o.enclave   = ctx.enclave;
    walker_pwc_s1_fill_o.virt      = ctx.virt;
    walker_pwc_s1_fill_o.asid      = ctx.asid;
    walker_pwc_s1_fill_o.vmid      = ctx.vmid;
    walker_pwc_s1_fill_o.s1_mode   = ctx.s1_mode;
    walker_pwc_s1_fill_o.g_mode    = ctx.g_mode;
    walker_pwc_s1_fill_o.level     = s1_level_q;
    walker_pwc_s1_fill_o.vpn       = req_q.vpn[PWC_TAG_VPN_LSB+:PWC_TAG_VPN_W];
    walker_pwc_s1_fill_o.table_ppn = s1_host_q;
    walker_pwc_s1_fill_o.key       = own_walker_resp_i.entry.key;
    walker_pwc_s1_fill_o.is_global = s1_global_q;
  end

  assign walker_own_req_valid_o = (state_q == S1_CHECK) || gstage_own_valid;

  always_comb begin
    walker_own_req_o = gstage_own_req;
    if (state_q == S1_CHECK) begin
      walker_own_req_o.ppn  = s1_host_q;
      walker_own_req_o.kind = CHECK_S1_TABLE;
    end
  end

  assign walker_read_valid_o = (state_q == S1_READ) || gstage_read_valid;

  always_comb begin
    walker_read_o = gstage_read;
    if (state_q == S1_READ) begin
      walker_read_o.addr = {s1_host_q, s1_index, 3'b000};
      walker_read_o.key  = s1_key_q;
    end
  end

  // Handover, also of a walk that goes stale in this cycle
  assign walker_slot_valid_o = state_q == WALK_HANDOVER;

  always_comb begin
    walker_slot_o            = '0;
    walker_slot_o.req        = req_q;
    walker_slot_o.fault      = fault_q;
    walker_slot_o.fault_info = fault_info_q;
    walker_slot_o.gppn       = gppn_q;
    walker_slot_o.ppn        = g_leaf_q.ppn;
    walker_slot_o.s1_reached = s1_reached_q;
    walker_slot_o.s1_leaf    = s1_leaf_q;
    walker_slot_o.g_reached  = g_reached_q;
    walker_slot_o.g_leaf     = g_leaf_q;
  end

  // Response tags are matched by pgo_ptw; privilege, SUM and both MXR bits are the L1's
  logic unused_fields;

  assign unused_fields = ^{pwc_walker_resp_i.walker, own_walker_resp_i.tag,
                           own_walker_resp_i.granule, read_walker_resp_i.tag, ctx.priv, ctx.sum,
                           ctx.mxr_s1, ctx.mxr_g, own_walker_resp_i.entry.reserved};

endmodule
