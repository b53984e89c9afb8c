// Nested G-stage translation of one walker
//
// The stage-1 walk hands us one guest physical address at a time, either a stage-1 table page or
// the final guest page. We look it up in the G-stage cache, and on a miss walk the G-stage tables,
// checking each table page as host-owned before reading it. The leaf or the fault is held in
// G_DONE for one cycle, where the walker takes it. A stale walk stops at the next answer.

module pgo_ptw_gstage
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Translation for the stage-1 walk
    input  logic                    walker_gstage_start_i,
    input  logic                    walker_gstage_final_i,
    input  logic        [GPA_W-1:0] walker_gstage_target_i,
    input  xlate_ctx_t              walker_gstage_ctx_i,
    input  logic                    walker_gstage_stale_i,
    output logic                    gstage_walker_done_o,
    output logic                    gstage_walker_fault_o,
    output walk_fault_t             gstage_walker_fault_info_o,
    output logic                    gstage_walker_leaf_found_o,
    output g_leaf_t                 gstage_walker_leaf_o,

    // G-stage cache
    output logic         gstage_pwc_lookup_valid_o,
    output pwc_lookup_t  gstage_pwc_lookup_o,
    input  logic         pwc_gstage_lookup_grant_i,
    input  logic         pwc_gstage_resp_valid_i,
    input  pwc_resp_t    pwc_gstage_resp_i,
    output logic         gstage_pwc_fill_valid_o,
    output pwc_g_entry_t gstage_pwc_fill_o,

    // Ownership of G-stage table pages
    output logic      gstage_own_req_valid_o,
    output own_req_t  gstage_own_req_o,
    input  logic      own_gstage_req_grant_i,
    input  logic      own_gstage_resp_valid_i,
    input  own_resp_t own_gstage_resp_i,

    // G-stage PTE reads
    output logic       gstage_read_valid_o,
    output read_req_t  gstage_read_o,
    input  logic       read_gstage_grant_i,
    input  logic       read_gstage_resp_valid_i,
    input  read_resp_t read_gstage_resp_i
);

  typedef enum logic [3:0] {
    G_IDLE        = 4'd0,
    G_LOOKUP      = 4'd1,
    G_LOOKUP_WAIT = 4'd2,
    G_CHECK       = 4'd3,
    G_CHECK_WAIT  = 4'd4,
    G_READ        = 4'd5,
    G_READ_WAIT   = 4'd6,
    G_DECODE      = 4'd7,
    G_DONE        = 4'd8
  } gstage_state_e;

  localparam logic [READ_TAG_W-1:0] TAG = READ_TAG_W'(INDEX);

  gstage_state_e                   state_q;
  gstage_state_e                   state_d;
  logic                            fault_q;
  logic                            fault_d;
  logic                            final_q;
  logic          [      GPA_W-1:0] target_q;
  logic          [    LEVEL_W-1:0] level_q;
  logic          [    LEVEL_W-1:0] level_d;
  logic          [      PPN_W-1:0] table_q;
  logic          [      PPN_W-1:0] table_d;
  logic          [      KEY_W-1:0] key_q;
  logic          [      KEY_W-1:0] key_d;
  pte_t                            pte_q;
  pte_t                            pte_d;
  logic                            leaf_found_q;
  logic                            leaf_found_d;
  g_leaf_t                         leaf_q;
  g_leaf_t                         leaf_d;
  walk_fault_t                     fault_info_q;
  walk_fault_t                     fault_info_d;

  xlate_ctx_t                      ctx;
  logic                            stale;
  logic          [    LEVEL_W-1:0] top;
  logic          [PTE_INDEX_W-1:0] index;
  logic          [            1:0] root_page;
  logic          [      PPN_W-1:0] root_table;
  pte_kind_e                       pte_kind;
  logic          [  PTE_PPN_W-1:0] output_ppn;

  assign ctx   = walker_gstage_ctx_i;
  assign stale = walker_gstage_stale_i;
  assign top   = g_top_level(ctx.g_mode);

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

  // Table index of the current level; the root spans four pages
  always_comb begin
    case (level_q)
      2'd0:    index = target_q[OFFSET_W+0+:PTE_INDEX_W];
      2'd1:    index = target_q[OFFSET_W+9+:PTE_INDEX_W];
      2'd2:    index = target_q[OFFSET_W+18+:PTE_INDEX_W];
      default: index = target_q[OFFSET_W+27+:PTE_INDEX_W];
    endcase
    root_page = (ctx.g_mode == G_SV48X4) ? target_q[OFFSET_W+36+:2] : target_q[OFFSET_W+27+:2];
  end

  assign root_table = {ctx.g_root[PPN_W-1:2], root_page};
  assign pte_kind = pte_decode(pte_q, level_q, 1'b1, ctx.pbmte_g);
  assign output_ppn = leaf_ppn(pte_q, level_q, PTE_PPN_W'(target_q[GPA_W-1:OFFSET_W]));

  // A usable leaf fills the G-stage cache, stale or not; the walker has it dropped when stale
  assign gstage_pwc_fill_valid_o = (state_q == G_DECODE) && (pte_kind == PTE_LEAF)
                                && (final_q || pte_q.read)
                                && (output_ppn[PTE_PPN_W-1:PPN_W] == '0);

  // G-stage state machine
  always_comb begin
    state_d      = state_q;
    fault_d      = fault_q;
    level_d      = level_q;
    table_d      = table_q;
    key_d        = key_q;
    pte_d        = pte_q;
    leaf_found_d = leaf_found_q;
    leaf_d       = leaf_q;
    fault_info_d = fault_info_q;

    case (state_q)
      G_IDLE: begin
        if (walker_gstage_start_i) begin
          fault_d      = 1'b0;
          leaf_found_d = 1'b0;
          state_d      = G_LOOKUP;
        end
      end

      // G-stage cache
      G_LOOKUP: begin
        if (pwc_gstage_lookup_grant_i) begin
          state_d = G_LOOKUP_WAIT;
        end
      end

      G_LOOKUP_WAIT: begin
        if (pwc_gstage_resp_valid_i) begin
          if (stale) begin
            state_d = G_DONE;
          end else if (pwc_gstage_resp_i.hit) begin
            leaf_found_d = 1'b1;
            leaf_d       = pwc_gstage_resp_i.leaf;
            state_d      = G_DONE;
            // MXR covers explicit loads only, so the implicit read of a VS-stage table needs R
            if (!final_q && !pwc_gstage_resp_i.leaf.read) begin
              fault_d = 1'b1;
              fault_info_d = make_fault(
                WALK_GUEST_FAULT,
                1'b1,
                1'b0,
                1'b1,
                size_level(
                  pwc_gstage_resp_i.leaf.size
                ),
                target_q,
                '0
              );
            end
          end else begin
            level_d = top;
            table_d = root_table;
            if (ctx.g_root[PTE_PPN_W-1:PPN_W] != '0) begin
              fault_d = 1'b1;
              fault_info_d =
                  make_fault(WALK_ACCESS_FAULT, !final_q, 1'b0, 1'b1, top, target_q, root_table);
              state_d = G_DONE;
            end else begin
              state_d = G_CHECK;
            end
          end
        end
      end

      // Ownership of a G-stage table page
      G_CHECK: begin
        if (own_gstage_req_grant_i) begin
          state_d = G_CHECK_WAIT;
        end
      end

      G_CHECK_WAIT: begin
        if (own_gstage_resp_valid_i) begin
          if (stale) begin
            state_d = G_DONE;
          end else if (own_gstage_resp_i.error || !own_table_ok(
                  own_gstage_resp_i.entry, CHECK_G_TABLE, ctx.enclave
              )) begin
            fault_d = 1'b1;
            fault_info_d =
                denial(!final_q, 1'b1, level_q, target_q, table_q, own_gstage_resp_i.entry);
            state_d = G_DONE;
          end else begin
            key_d   = own_gstage_resp_i.entry.key;
            state_d = G_READ;
          end
        end
      end

      // G-stage PTE
      G_READ: begin
        if (read_gstage_grant_i) begin
          state_d = G_READ_WAIT;
        end
      end

      G_READ_WAIT: begin
        if (read_gstage_resp_valid_i) begin
          pte_d = read_gstage_resp_i.data;
          if (stale) begin
            state_d = G_DONE;
          end else if (read_gstage_resp_i.error) begin
            fault_d = 1'b1;
            fault_info_d =
                make_fault(WALK_ACCESS_FAULT, !final_q, 1'b0, 1'b1, level_q, target_q, table_q);
            state_d = G_DONE;
          end else begin
            state_d = G_DECODE;
          end
        end
      end

      G_DECODE: begin
        state_d = G_DONE;
        if (stale) begin
          fault_d = 1'b0;
        end else if (pte_kind == PTE_POINTER) begin
          level_d = level_q - 1'b1;
          table_d = pte_q.ppn[PPN_W-1:0];
          if (pte_q.ppn[PTE_PPN_W-1:PPN_W] != '0) begin
            fault_d = 1'b1;
            fault_info_d = make_fault(
              WALK_ACCESS_FAULT,
              !final_q,
              1'b0,
              1'b1,
              level_q - 1'b1,
              target_q,
              pte_q.ppn[PPN_W-1:0]
            );
          end else begin
            state_d = G_CHECK;
          end
        end else if (pte_kind == PTE_LEAF) begin
          leaf_found_d   = 1'b1;
          leaf_d.ppn     = output_ppn[PPN_W-1:0];
          leaf_d.size    = leaf_size(pte_q, level_q);
          leaf_d.read    = pte_q.read;
          leaf_d.write   = pte_q.write;
          leaf_d.execute = pte_q.execute;
          leaf_d.dirty   = pte_q.dirty;
          leaf_d.pbmt    = pte_q.pbmt;
          if (!final_q && !pte_q.read) begin
            fault_d = 1'b1;
            fault_info_d =
                make_fault(WALK_GUEST_FAULT, 1'b1, 1'b0, 1'b1, level_q, target_q, table_q);
          end else if (output_ppn[PTE_PPN_W-1:PPN_W] != '0) begin
            fault_d = 1'b1;
            fault_info_d =
                make_fault(WALK_ACCESS_FAULT, !final_q, 1'b0, 1'b1, level_q, target_q, table_q);
          end
        end else begin
          fault_d = 1'b1;
          fault_info_d =
              make_fault(WALK_GUEST_FAULT, !final_q, 1'b0, 1'b1, level_q, target_q, table_q);
        end
      end

      G_DONE: begin
        state_d = G_IDLE;
      end

      default: begin
        state_d = G_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= G_IDLE;
      fault_q <= 1'b0;
    end else begin
      state_q <= state_d;
      fault_q <= fault_d;
    end
  end

  // Translation context, written only while a translation is in progress
  logic translate_enable;

  assign translate_enable = (state_q != G_IDLE) || walker_gstage_start_i;

  always_ff @(posedge clk_i) begin
    if (walker_gstage_start_i) begin
      final_q  <= walker_gstage_final_i;
      target_q <= walker_gstage_target_i;
    end
    if (translate_enable) begin
      level_q      <= level_d;
      table_q      <= table_d;
      key_q        <= key_d;
      pte_q        <= pte_d;
      leaf_found_q <= leaf_found_d;
      leaf_q       <= leaf_d;
      fault_info_q <= fault_info_d;
    end
  end

  // Answer to the walker
  assign gstage_walker_done_o       = state_q == G_DONE;
  assign gstage_walker_fault_o      = fault_q;
  assign gstage_walker_fault_info_o = fault_info_q;
  assign gstage_walker_leaf_found_o = leaf_found_q;
  assign gstage_walker_leaf_o       = leaf_q;

  // Requests
  assign gstage_pwc_lookup_valid_o  = state_q == G_LOOKUP;

  always_comb begin
    gstage_pwc_lookup_o         = '0;
    gstage_pwc_lookup_o.kind    = LOOKUP_G;
    gstage_pwc_lookup_o.walker  = WALKER_W'(INDEX);
    gstage_pwc_lookup_o.enclave = ctx.enclave;
    gstage_pwc_lookup_o.virt    = ctx.virt;
    gstage_pwc_lookup_o.asid    = ctx.asid;
    gstage_pwc_lookup_o.vmid    = ctx.vmid;
    gstage_pwc_lookup_o.s1_mode = ctx.s1_mode;
    gstage_pwc_lookup_o.g_mode  = ctx.g_mode;
    gstage_pwc_lookup_o.vpn     = target_q[GPA_W-1:OFFSET_W];
  end

  always_comb begin
    gstage_pwc_fill_o         = '0;
    gstage_pwc_fill_o.enclave = ctx.enclave;
    gstage_pwc_fill_o.vmid    = ctx.vmid;
    gstage_pwc_fill_o.g_mode  = ctx.g_mode;
    gstage_pwc_fill_o.gppn    = target_q[GPA_W-1:OFFSET_W];
    gstage_pwc_fill_o.leaf    = leaf_d;
  end

  assign gstage_own_req_valid_o   = state_q == G_CHECK;
  assign gstage_own_req_o.tag     = TAG;
  assign gstage_own_req_o.ppn     = table_q;
  assign gstage_own_req_o.enclave = ctx.enclave;
  assign gstage_own_req_o.kind    = CHECK_G_TABLE;

  assign gstage_read_valid_o      = state_q == G_READ;
  assign gstage_read_o.tag        = TAG;
  assign gstage_read_o.addr       = {table_q, index, 3'b000};
  assign gstage_read_o.key        = key_q;

  // Response tags are matched by pgo_ptw; the page offset of the target is never translated
  logic unused_fields;

  assign unused_fields = ^{pwc_gstage_resp_i.walker, pwc_gstage_resp_i.level,
                           pwc_gstage_resp_i.table_ppn, pwc_gstage_resp_i.key,
                           pwc_gstage_resp_i.is_global, own_gstage_resp_i.tag,
                           own_gstage_resp_i.granule, own_gstage_resp_i.entry.reserved,
                           read_gstage_resp_i.tag, target_q[OFFSET_W-1:0], ctx.priv, ctx.sum,
                           ctx.mxr_s1, ctx.mxr_g, ctx.pbmte_s1, ctx.s1_root};

endmodule
