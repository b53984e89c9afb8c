// One nested page-table walker
//
// A walk starts with a stage-1 walk cache lookup and then reads the remaining stage-1 levels. Each
// stage-1 table page is translated through the G-stage (G-stage cache or a nested G-stage walk whose
// table pages are checked as host-owned), checked as owned by the requester, and then read with the
// key index from that check. The final guest page is translated the same way, and the walk is handed
// to its completion slot. A walk that went stale waits for the answer it has outstanding and starts
// again from the walk cache lookup.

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

  typedef enum logic [4:0] {
    WALK_IDLE      = 5'd0,
    WALK_START     = 5'd1,
    S1_LOOKUP      = 5'd2,
    S1_LOOKUP_WAIT = 5'd3,
    S1_TABLE       = 5'd4,
    S1_CHECK       = 5'd5,
    S1_CHECK_WAIT  = 5'd6,
    S1_READ        = 5'd7,
    S1_READ_WAIT   = 5'd8,
    S1_DECODE      = 5'd9,
    G_LOOKUP       = 5'd10,
    G_LOOKUP_WAIT  = 5'd11,
    G_CHECK        = 5'd12,
    G_CHECK_WAIT   = 5'd13,
    G_READ         = 5'd14,
    G_READ_WAIT    = 5'd15,
    G_DECODE       = 5'd16,
    G_DONE         = 5'd17,
    WALK_HANDOVER  = 5'd18
  } walker_state_e;

  localparam logic [READ_TAG_W-1:0] TAG = READ_TAG_W'(INDEX);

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
  logic          [      GPA_W-1:0] g_target_q;
  logic          [      GPA_W-1:0] g_target_d;
  logic          [    LEVEL_W-1:0] g_level_q;
  logic          [    LEVEL_W-1:0] g_level_d;
  logic          [      PPN_W-1:0] g_table_q;
  logic          [      PPN_W-1:0] g_table_d;
  logic          [      KEY_W-1:0] g_key_q;
  logic          [      KEY_W-1:0] g_key_d;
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
  logic          [PTE_INDEX_W-1:0] g_index;
  logic          [            1:0] g_root_page;
  logic                            canonical;
  logic                            table_readable;
  pte_kind_e                       pte_kind;
  logic          [  PTE_PPN_W-1:0] s1_output;
  logic          [  PTE_PPN_W-1:0] g_output;
  s1_leaf_t                        s1_bare_leaf;
  g_leaf_t                         g_bare_leaf;

  assign ctx        = req_q.ctx;
  assign stale_seen = stale_q || ptw_walker_stale_i;
  assign s1_top     = s1_top_level(ctx.s1_mode);
  assign g_top      = g_top_level(ctx.g_mode);

  // Guest page numbers that the G-stage mode cannot hold
  function automatic logic gppn_too_wide(logic [PTE_PPN_W-1:29] page, g_mode_e mode);
    return (mode == G_SV48X4) ? (page[PTE_PPN_W-1:38] != '0) : (page != '0);
  endfunction

  function automatic walk_fault_t make_fault(walk_status_e status, logic implicit, logic own_denied,
                                             logic g_stage, logic [LEVEL_W-1:0] level,
                                             logic [GPA_W-1:0] gpa, logic [PPN_W-1:0] table_ppn);
    walk_fault_t fault;
    fault            = '0;
    fault.status     = status;
    fault.implicit   = implicit;
    fault.own_denied = own_denied;
    fault.g_stage    = g_stage;
    fault.level      = level;
    fault.gpa        = gpa;
    fault.table_ppn  = table_ppn;
    return fault;
  endfunction

  // Table-page denial, with the owner fields of the entry that denied it for the violation log
  function automatic walk_fault_t denial(logic implicit, logic g_stage, logic [LEVEL_W-1:0] level,
                                         logic [GPA_W-1:0] gpa, logic [PPN_W-1:0] table_ppn,
                                         logic [ENCLAVE_W-1:0] owner, logic owned,
                                         own_state_e own_state);
    walk_fault_t fault;
    fault           = make_fault(WALK_ACCESS_FAULT, implicit, 1'b1, g_stage, level, gpa, table_ppn);
    fault.owner     = owner;
    fault.owned     = owned;
    fault.own_state = own_state;
    return fault;
  endfunction

  function automatic logic [LEVEL_W-1:0] size_level(page_size_e size);
    logic [LEVEL_W-1:0] level;
    case (size)
      SIZE_2M:   level = 2'd1;
      SIZE_1G:   level = 2'd2;
      SIZE_512G: level = 2'd3;
      default:   level = 2'd0;
    endcase
    return level;
  endfunction

  // Table indices of the current levels
  always_comb begin
    case (s1_level_q)
      2'd0:    s1_index = req_q.vpn[0+:PTE_INDEX_W];
      2'd1:    s1_index = req_q.vpn[9+:PTE_INDEX_W];
      2'd2:    s1_index = req_q.vpn[18+:PTE_INDEX_W];
      default: s1_index = req_q.vpn[27+:PTE_INDEX_W];
    endcase
    case (g_level_q)
      2'd0:    g_index = g_target_q[OFFSET_W+0+:PTE_INDEX_W];
      2'd1:    g_index = g_target_q[OFFSET_W+9+:PTE_INDEX_W];
      2'd2:    g_index = g_target_q[OFFSET_W+18+:PTE_INDEX_W];
      default: g_index = g_target_q[OFFSET_W+27+:PTE_INDEX_W];
    endcase
    g_root_page = (ctx.g_mode == G_SV48X4) ? g_target_q[OFFSET_W+36+:2] : g_target_q[OFFSET_W+27+:2];
  end

  // Visible address bits of the request fit the mode
  always_comb begin
    if (ctx.s1_mode == S1_SV48) begin
      canonical = (req_q.vpn[VPN_W-1:35] == '0) || (req_q.vpn[VPN_W-1:35] == '1);
    end else begin
      canonical = (req_q.vpn[VPN_W-1:26] == '0) || (req_q.vpn[VPN_W-1:26] == '1);
    end
  end

  assign pte_kind = pte_decode(
      pte_q,
      (state_q == G_DECODE) ? g_level_q : s1_level_q,
      state_q == G_DECODE,
      (state_q == G_DECODE) ? ctx.pbmte_g : ctx.pbmte_s1
  );
  assign s1_output = leaf_ppn(pte_q, s1_level_q, PTE_PPN_W'(req_q.vpn));
  assign g_output = leaf_ppn(pte_q, g_level_q, PTE_PPN_W'(g_target_q[GPA_W-1:OFFSET_W]));

  // MXR covers explicit loads only, so the implicit read of a VS-stage table needs R
  assign table_readable = g_leaf_q.read;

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

  // Walk state machine
  always_comb begin
    state_d                    = state_q;
    stale_d                    = stale_seen && (state_q != WALK_IDLE);
    req_d                      = req_q;
    s1_level_d                 = s1_level_q;
    s1_table_d                 = s1_table_q;
    s1_host_d                  = s1_host_q;
    s1_key_d                   = s1_key_q;
    s1_global_d                = s1_global_q;
    pte_d                      = pte_q;
    g_final_d                  = g_final_q;
    g_target_d                 = g_target_q;
    g_level_d                  = g_level_q;
    g_table_d                  = g_table_q;
    g_key_d                    = g_key_q;
    s1_reached_d               = s1_reached_q;
    s1_leaf_d                  = s1_leaf_q;
    g_reached_d                = g_reached_q;
    g_leaf_d                   = g_leaf_q;
    gppn_d                     = gppn_q;
    fault_d                    = fault_q;
    fault_info_d               = fault_info_q;

    walker_pwc_s1_fill_valid_o = 1'b0;
    walker_pwc_g_fill_valid_o  = 1'b0;
    walker_slot_valid_o        = 1'b0;

    case (state_q)
      WALK_IDLE: begin
        if (ptw_walker_start_valid_i) begin
          req_d   = ptw_walker_start_req_i;
          state_d = WALK_START;
        end
      end

      // Mode and address checks
      WALK_START: begin
        stale_d      = 1'b0;
        fault_d      = 1'b0;
        s1_reached_d = ctx.s1_mode == S1_BARE;
        s1_leaf_d    = s1_bare_leaf;
        g_reached_d  = ctx.g_mode == G_BARE;
        g_leaf_d     = g_bare_leaf;
        gppn_d       = req_q.vpn;
        if (ctx.s1_mode != S1_BARE) begin
          if (!canonical) begin
            fault_d      = 1'b1;
            fault_info_d = make_fault(WALK_PAGE_FAULT, 1'b0, 1'b0, 1'b0, s1_top, '0, '0);
            state_d      = WALK_HANDOVER;
          end else begin
            state_d = S1_LOOKUP;
          end
        end else if (ctx.g_mode == G_BARE) begin
          g_leaf_d.ppn = req_q.vpn[PPN_W-1:0];
          if (req_q.vpn[VPN_W-1:PPN_W] != '0) begin
            fault_d      = 1'b1;
            fault_info_d = make_fault(WALK_ACCESS_FAULT, 1'b0, 1'b0, 1'b0, '0, '0, '0);
          end
          state_d = WALK_HANDOVER;
        end else if (gppn_too_wide({6'b0, req_q.vpn[VPN_W-1:29]}, ctx.g_mode)) begin
          fault_d = 1'b1;
          fault_info_d = make_fault(WALK_GUEST_FAULT, 1'b0, 1'b0, 1'b1, g_top,
                                    {req_q.vpn, {OFFSET_W{1'b0}}}, '0);
          state_d = WALK_HANDOVER;
        end else begin
          g_final_d  = 1'b1;
          g_target_d = {req_q.vpn, {OFFSET_W{1'b0}}};
          state_d    = G_LOOKUP;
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
          g_final_d  = 1'b0;
          g_target_d = {s1_table_q[VPN_W-1:0], s1_index, 3'b000};
          if (gppn_too_wide(s1_table_q[PTE_PPN_W-1:29], ctx.g_mode)) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(
              WALK_GUEST_FAULT,
              1'b1,
              1'b0,
              1'b1,
              g_top,
              {
                s1_table_q[VPN_W-1:0], s1_index, 3'b000
              },
              '0
            );
            state_d = WALK_HANDOVER;
          end else begin
            state_d = G_LOOKUP;
          end
        end
      end

      // Ownership of a stage-1 table page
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
            fault_info_d = denial(1'b0, 1'b0, s1_level_q, '0, s1_host_q,
                                  own_walker_resp_i.entry.owner, own_walker_resp_i.entry.owned,
                                  own_walker_resp_i.entry.state);
            state_d = WALK_HANDOVER;
          end else begin
            s1_key_d                   = own_walker_resp_i.entry.key;
            walker_pwc_s1_fill_valid_o = s1_level_q != s1_top;
            state_d                    = S1_READ;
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
            g_final_d  = 1'b1;
            g_target_d = {s1_output[VPN_W-1:0], {OFFSET_W{1'b0}}};
            state_d    = G_LOOKUP;
          end
        end else begin
          fault_d      = 1'b1;
          fault_info_d = make_fault(WALK_PAGE_FAULT, 1'b0, 1'b0, 1'b0, s1_level_q, '0, s1_host_q);
          state_d      = WALK_HANDOVER;
        end
      end

      // G-stage walk cache
      G_LOOKUP: begin
        if (pwc_walker_lookup_grant_i) begin
          state_d = G_LOOKUP_WAIT;
        end
      end

      G_LOOKUP_WAIT: begin
        if (pwc_walker_resp_valid_i) begin
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (pwc_walker_resp_i.hit) begin
            g_reached_d = g_final_q;
            g_leaf_d    = pwc_walker_resp_i.leaf;
            state_d     = G_DONE;
          end else begin
            g_level_d = g_top;
            g_table_d = {ctx.g_root[PPN_W-1:2], g_root_page};
            if (ctx.g_root[PTE_PPN_W-1:PPN_W] != '0) begin
              fault_d = 1'b1;
              fault_info_d = make_fault(
                WALK_ACCESS_FAULT,
                !g_final_q,
                1'b0,
                1'b1,
                g_top,
                g_target_q,
                {
                  ctx.g_root[PPN_W-1:2], g_root_page
                }
              );
              state_d = WALK_HANDOVER;
            end else begin
              state_d = G_CHECK;
            end
          end
        end
      end

      // Ownership of a G-stage table page
      G_CHECK: begin
        if (own_walker_req_grant_i) begin
          state_d = G_CHECK_WAIT;
        end
      end

      G_CHECK_WAIT: begin
        if (own_walker_resp_valid_i) begin
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (own_walker_resp_i.error || !own_table_ok(
                  own_walker_resp_i.entry, CHECK_G_TABLE, ctx.enclave
              )) begin
            fault_d = 1'b1;
            fault_info_d = denial(!g_final_q, 1'b1, g_level_q, g_target_q, g_table_q,
                                  own_walker_resp_i.entry.owner, own_walker_resp_i.entry.owned,
                                  own_walker_resp_i.entry.state);
            state_d = WALK_HANDOVER;
          end else begin
            g_key_d = own_walker_resp_i.entry.key;
            state_d = G_READ;
          end
        end
      end

      // G-stage PTE
      G_READ: begin
        if (read_walker_grant_i) begin
          state_d = G_READ_WAIT;
        end
      end

      G_READ_WAIT: begin
        if (read_walker_resp_valid_i) begin
          pte_d = read_walker_resp_i.data;
          if (stale_seen) begin
            state_d = WALK_START;
          end else if (read_walker_resp_i.error) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(WALK_ACCESS_FAULT, !g_final_q, 1'b0, 1'b1, g_level_q,
                                      g_target_q, g_table_q);
            state_d = WALK_HANDOVER;
          end else begin
            state_d = G_DECODE;
          end
        end
      end

      G_DECODE: begin
        if (stale_seen) begin
          state_d = WALK_START;
        end else if (pte_kind == PTE_POINTER) begin
          g_level_d = g_level_q - 1'b1;
          g_table_d = pte_q.ppn[PPN_W-1:0];
          if (pte_q.ppn[PTE_PPN_W-1:PPN_W] != '0) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(
              WALK_ACCESS_FAULT,
              !g_final_q,
              1'b0,
              1'b1,
              g_level_q - 1'b1,
              g_target_q,
              pte_q.ppn[PPN_W-1:0]
            );
            state_d = WALK_HANDOVER;
          end else begin
            state_d = G_CHECK;
          end
        end else if (pte_kind == PTE_LEAF) begin
          g_reached_d      = g_final_q;
          g_leaf_d.ppn     = g_output[PPN_W-1:0];
          g_leaf_d.size    = leaf_size(pte_q, g_level_q);
          g_leaf_d.read    = pte_q.read;
          g_leaf_d.write   = pte_q.write;
          g_leaf_d.execute = pte_q.execute;
          g_leaf_d.dirty   = pte_q.dirty;
          g_leaf_d.pbmt    = pte_q.pbmt;
          if (!g_final_q && !pte_q.read) begin
            fault_d = 1'b1;
            fault_info_d =
                make_fault(WALK_GUEST_FAULT, 1'b1, 1'b0, 1'b1, g_level_q, g_target_q, g_table_q);
            state_d = WALK_HANDOVER;
          end else if (g_output[PTE_PPN_W-1:PPN_W] != '0) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(WALK_ACCESS_FAULT, !g_final_q, 1'b0, 1'b1, g_level_q,
                                      g_target_q, g_table_q);
            state_d = WALK_HANDOVER;
          end else begin
            walker_pwc_g_fill_valid_o = 1'b1;
            state_d                   = G_DONE;
          end
        end else begin
          fault_d = 1'b1;
          fault_info_d = make_fault(WALK_GUEST_FAULT, !g_final_q, 1'b0, 1'b1, g_level_q, g_target_q,
                                    g_table_q);
          state_d = WALK_HANDOVER;
        end
      end

      // G-stage translation found
      G_DONE: begin
        if (stale_seen) begin
          state_d = WALK_START;
        end else if (g_final_q) begin
          state_d = WALK_HANDOVER;
        end else if (!table_readable) begin
          fault_d = 1'b1;
          fault_info_d = make_fault(WALK_GUEST_FAULT, 1'b1, 1'b0, 1'b1, size_level(g_leaf_q.size),
                                    g_target_q, '0);
          state_d = WALK_HANDOVER;
        end else begin
          s1_host_d = g_leaf_q.ppn;
          state_d   = S1_CHECK;
        end
      end

      WALK_HANDOVER: begin
        if (stale_seen) begin
          state_d = WALK_START;
        end else begin
          walker_slot_valid_o = 1'b1;
          state_d             = WALK_IDLE;
        end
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
      g_target_q   <= g_target_d;
      g_level_q    <= g_level_d;
      g_table_q    <= g_table_d;
      g_key_q      <= g_key_d;
      s1_reached_q <= s1_reached_d;
      s1_leaf_q    <= s1_leaf_d;
      g_reached_q  <= g_reached_d;
      g_leaf_q     <= g_leaf_d;
      gppn_q       <= gppn_d;
      fault_info_q <= fault_info_d;
    end
  end

  // Requests
  assign walker_ptw_idle_o = state_q == WALK_IDLE;

  assign walker_pwc_lookup_valid_o = (state_q == S1_LOOKUP) || (state_q == G_LOOKUP);

  always_comb begin
    walker_pwc_lookup_o         = '0;
    walker_pwc_lookup_o.kind    = (state_q == G_LOOKUP) ? LOOKUP_G : LOOKUP_S1;
    walker_pwc_lookup_o.walker  = WALKER_W'(INDEX);
    walker_pwc_lookup_o.enclave = ctx.enclave;
    walker_pwc_lookup_o.virt    = ctx.virt;
    walker_pwc_lookup_o.asid    = ctx.asid;
    walker_pwc_lookup_o.vmid    = ctx.vmid;
    walker_pwc_lookup_o.s1_mode = ctx.s1_mode;
    walker_pwc_lookup_o.g_mode  = ctx.g_mode;
    walker_pwc_lookup_o.vpn     = (state_q == G_LOOKUP) ? g_target_q[GPA_W-1:OFFSET_W] : req_q.vpn;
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

  always_comb begin
    walker_pwc_g_fill_o         = '0;
    walker_pwc_g_fill_o.enclave = ctx.enclave;
    walker_pwc_g_fill_o.vmid    = ctx.vmid;
    walker_pwc_g_fill_o.g_mode  = ctx.g_mode;
    walker_pwc_g_fill_o.gppn    = g_target_q[GPA_W-1:OFFSET_W];
    walker_pwc_g_fill_o.leaf    = g_leaf_d;
  end

  assign walker_own_req_valid_o = (state_q == S1_CHECK) || (state_q == G_CHECK);

  always_comb begin
    walker_own_req_o.tag     = TAG;
    walker_own_req_o.ppn     = (state_q == G_CHECK) ? g_table_q : s1_host_q;
    walker_own_req_o.enclave = ctx.enclave;
    walker_own_req_o.kind    = (state_q == G_CHECK) ? CHECK_G_TABLE : CHECK_S1_TABLE;
  end

  assign walker_read_valid_o = (state_q == S1_READ) || (state_q == G_READ);

  always_comb begin
    walker_read_o.tag = TAG;
    if (state_q == G_READ) begin
      walker_read_o.addr = {g_table_q, g_index, 3'b000};
      walker_read_o.key  = g_key_q;
    end else begin
      walker_read_o.addr = {s1_host_q, s1_index, 3'b000};
      walker_read_o.key  = s1_key_q;
    end
  end

  // Handover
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
