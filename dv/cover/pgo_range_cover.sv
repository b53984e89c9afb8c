// Functional coverage of the run-time parameter range, bound into every pgo_top
//
// Answers are sampled at the core ports with the context that was in force when their request
// was accepted, which we keep per port and core tag. Responses carry no page sizes, so the leaf
// sizes are sampled where the walk finds them: the stage-1 leaf on each walk completion, with
// the context of its walk request, and the G-stage leaf on each fill of the G-stage cache.

module pgo_range_cover
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    // Core ports: fetch, load, store
    input logic             [         2:0] core_req_taken,
    input xlate_req_t       [         2:0] core_req,
    input logic             [         2:0] core_resp_valid,
    input xlate_resp_t      [         2:0] core_resp,
    // Context CSR copies in force
    input csr_state_t                      regs_tlb_csr,
    // Fences
    input logic                            core_fence_taken,
    input fence_req_t                      core_fence_req,
    // Walks
    input logic                            l2_ptw_walk_taken,
    input walk_req_t                       l2_ptw_walk_req,
    input logic                            ptw_l2_walk_valid,
    input walk_resp_t                      ptw_l2_walk_resp,
    input logic                            pwc_g_fill_valid,
    input pwc_g_entry_t                    pwc_g_fill
);

  localparam int unsigned PORTS = 3;
  localparam int unsigned CORE_TAGS = 1 << CORE_TAG_W;
  localparam logic [ASID_W-1:0] ASID_MAX = '1;
  localparam logic [VMID_W-1:0] VMID_MAX = '1;
  localparam logic [ENCLAVE_W-1:0] ENCLAVE_MAX = '1;
  localparam logic [KEY_W-1:0] KEY_MAX = '1;

  typedef enum logic [1:0] {
    OUTCOME_TRANSLATED = 2'd0,
    OUTCOME_ACCESS     = 2'd1,
    OUTCOME_PAGE       = 2'd2,
    OUTCOME_GUEST_PAGE = 2'd3
  } outcome_e;

  // Request and the context it was accepted with
  typedef struct packed {
    logic                 virt;
    priv_e                priv;
    access_e              access;
    logic                 hlvx;
    s1_mode_e             s1_mode;
    g_mode_e              g_mode;
    logic [ASID_W-1:0]    asid;
    logic [VMID_W-1:0]    vmid;
    logic [ENCLAVE_W-1:0] enclave;
    logic                 sum;
    logic                 mxr;
    logic                 pbmte;
  } request_ctx_t;

  typedef struct packed {
    request_ctx_t ctx;
    outcome_e     outcome;
    xlate_resp_t  resp;
  } answer_t;

  function automatic request_ctx_t request_ctx(xlate_req_t req, csr_state_t csr);
    request_ctx_t ctx;
    ctx.virt    = req.virt;
    ctx.priv    = req.priv;
    ctx.access  = req.access;
    ctx.hlvx    = req.hlvx;
    ctx.s1_mode = req.virt ? csr.vsatp_mode : csr.satp_mode;
    ctx.g_mode  = req.virt ? csr.hgatp_mode : G_BARE;
    ctx.asid    = req.virt ? csr.vsatp_asid : csr.satp_asid;
    ctx.vmid    = req.virt ? csr.hgatp_vmid : '0;
    ctx.enclave = csr.enclave;
    ctx.sum     = req.virt ? csr.vsstatus_sum : csr.mstatus_sum;
    ctx.mxr     = csr.mstatus_mxr || (req.virt && csr.vsstatus_mxr);
    ctx.pbmte   = req.virt ? (csr.menvcfg_pbmte && csr.henvcfg_pbmte) : csr.menvcfg_pbmte;
    return ctx;
  endfunction

  function automatic outcome_e outcome_of(xlate_resp_t resp);
    if (!resp.fault) begin
      return OUTCOME_TRANSLATED;
    end
    case (resp.cause)
      CAUSE_FETCH_PAGE, CAUSE_LOAD_PAGE, CAUSE_STORE_PAGE: return OUTCOME_PAGE;
      CAUSE_FETCH_GUEST_PAGE, CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_GUEST_PAGE: return OUTCOME_GUEST_PAGE;
      default: return OUTCOME_ACCESS;
    endcase
  endfunction

  // Answers
  covergroup answer_cg with function sample (answer_t sampled);
    s1_mode: coverpoint sampled.ctx.s1_mode {
      bins bare = {S1_BARE};
      bins sv39 = {S1_SV39};
      bins sv48 = {S1_SV48};
    }
    g_mode: coverpoint sampled.ctx.g_mode {
      bins bare = {G_BARE};
      bins sv39x4 = {G_SV39X4};
      bins sv48x4 = {G_SV48X4};
    }
    virt: coverpoint sampled.ctx.virt {
      bins host = {1'b0};
      bins guest = {1'b1};
    }
    modes: cross s1_mode, g_mode;
    virt_by_s1_mode: cross virt, s1_mode;

    access: coverpoint sampled.ctx.access {
      bins load = {ACCESS_LOAD};
      bins store = {ACCESS_STORE};
      bins amo = {ACCESS_AMO};
      bins execute = {ACCESS_EXEC};
    }
    outcome: coverpoint sampled.outcome {
      bins translated = {OUTCOME_TRANSLATED};
      bins access_fault = {OUTCOME_ACCESS};
      bins page_fault = {OUTCOME_PAGE};
      bins guest_page_fault = {OUTCOME_GUEST_PAGE};
    }
    access_by_outcome: cross access, outcome;

    implicit: coverpoint sampled.resp.implicit iff (sampled.outcome == OUTCOME_GUEST_PAGE) {
      bins explicit = {1'b0};
      bins implicit = {1'b1};
    }
    hlvx: coverpoint sampled.ctx.hlvx iff (sampled.ctx.access == ACCESS_LOAD) {
      bins plain = {1'b0};
      bins hlvx = {1'b1};
    }
    hlvx_by_outcome: cross hlvx, outcome;
    priv: coverpoint sampled.ctx.priv {
      bins user = {PRIV_U};
      bins supervisor = {PRIV_S};
    }
    priv_by_outcome: cross priv, outcome;
    sum: coverpoint sampled.ctx.sum iff (sampled.ctx.priv == PRIV_S) {
      bins clear = {1'b0};
      bins set = {1'b1};
    }
    mxr: coverpoint sampled.ctx.mxr iff (sampled.ctx.access == ACCESS_LOAD) {
      bins clear = {1'b0};
      bins set = {1'b1};
    }

    pbmt: coverpoint sampled.resp.pbmt iff (sampled.outcome == OUTCOME_TRANSLATED) {
      bins pma = {PBMT_PMA};
      bins nc = {PBMT_NC};
      bins io = {PBMT_IO};
      illegal_bins reserved = {PBMT_RSVD};
    }
    pbmte: coverpoint sampled.ctx.pbmte {
      bins clear = {1'b0};
      bins set = {1'b1};
    }

    asid: coverpoint sampled.ctx.asid iff (sampled.ctx.s1_mode != S1_BARE) {
      bins zero = {'0};
      bins other = {[1 : ASID_MAX - 1]};
      bins max = {ASID_MAX};
    }
    vmid: coverpoint sampled.ctx.vmid iff (sampled.ctx.virt) {
      bins zero = {'0};
      bins other = {[1 : VMID_MAX - 1]};
      bins max = {VMID_MAX};
    }
    enclave: coverpoint sampled.ctx.enclave {
      bins host = {'0};
      bins other = {[1 : ENCLAVE_MAX - 1]};
      bins max = {ENCLAVE_MAX};
    }
    enclave_by_outcome: cross enclave, outcome;
    key: coverpoint sampled.resp.key iff (sampled.outcome == OUTCOME_TRANSLATED) {
      bins zero = {'0};
      bins other = {[1 : KEY_MAX - 1]};
      bins max = {KEY_MAX};
    }
    pa_top: coverpoint sampled.resp.paddr[PA_W-1] iff (sampled.outcome == OUTCOME_TRANSLATED) {
      bins clear = {1'b0};
      bins set = {1'b1};
    }
  endgroup

  // Stage-1 leaf of a finished walk
  covergroup s1_leaf_cg with function sample (s1_mode_e leaf_mode, page_size_e leaf_size, logic leaf_fragment);
    mode: coverpoint leaf_mode {
      bins sv39 = {S1_SV39};
      bins sv48 = {S1_SV48};
    }
    size: coverpoint leaf_size {
      bins size_4k = {SIZE_4K};
      bins size_64k = {SIZE_64K};
      bins size_2m = {SIZE_2M};
      bins size_1g = {SIZE_1G};
      bins size_512g = {SIZE_512G};
    }
    mode_by_size: cross mode, size;
    fragment: coverpoint leaf_fragment {
      bins whole = {1'b0};
      bins fragment = {1'b1};
    }
  endgroup

  // G-stage leaf, as the G-stage cache takes it
  covergroup g_leaf_cg with function sample (g_mode_e leaf_mode, page_size_e leaf_size);
    mode: coverpoint leaf_mode {
      bins sv39x4 = {G_SV39X4};
      bins sv48x4 = {G_SV48X4};
    }
    size: coverpoint leaf_size {
      bins size_4k = {SIZE_4K};
      bins size_64k = {SIZE_64K};
      bins size_2m = {SIZE_2M};
      bins size_1g = {SIZE_1G};
      bins size_512g = {SIZE_512G};
    }
    mode_by_size: cross mode, size;
  endgroup

  // Fences at the port
  covergroup fence_cg with function sample (fence_req_t request);
    kind: coverpoint request.kind {
      bins sfence_vma = {FENCE_SFENCE_VMA};
      bins hfence_vvma = {FENCE_HFENCE_VVMA};
      bins hfence_gvma = {FENCE_HFENCE_GVMA};
      bins sinval_vma = {FENCE_SINVAL_VMA};
      bins hinval_vvma = {FENCE_HINVAL_VVMA};
      bins hinval_gvma = {FENCE_HINVAL_GVMA};
      bins w_inval = {FENCE_W_INVAL};
      bins inval_ir = {FENCE_INVAL_IR};
    }
    invalidating_kind: coverpoint request.kind {
      bins sfence_vma = {FENCE_SFENCE_VMA};
      bins hfence_vvma = {FENCE_HFENCE_VVMA};
      bins hfence_gvma = {FENCE_HFENCE_GVMA};
      bins sinval_vma = {FENCE_SINVAL_VMA};
      bins hinval_vvma = {FENCE_HINVAL_VVMA};
      bins hinval_gvma = {FENCE_HINVAL_GVMA};
    }
    address: coverpoint request.addr_valid {
      bins all = {1'b0};
      bins one = {1'b1};
    }
    id: coverpoint request.id_valid {
      bins all = {1'b0};
      bins one = {1'b1};
    }
    kind_by_scope: cross invalidating_kind, address, id;
    sfence_virt: coverpoint request.virt
        iff ((request.kind == FENCE_SFENCE_VMA) || (request.kind == FENCE_SINVAL_VMA)) {
      bins host = {1'b0};
      bins guest = {1'b1};
    }
    asid: coverpoint request.id iff (request.id_valid && (request.kind != FENCE_HFENCE_GVMA)
                                   && (request.kind != FENCE_HINVAL_GVMA)) {
      bins zero = {'0};
      bins other = {[1 : ASID_MAX - 1]};
      bins max = {ASID_MAX};
    }
    vmid: coverpoint request.id[VMID_W-1:0] iff (request.id_valid && ((request.kind == FENCE_HFENCE_GVMA)
                                                || (request.kind == FENCE_HINVAL_GVMA))) {
      bins zero = {'0};
      bins other = {[1 : VMID_MAX - 1]};
      bins max = {VMID_MAX};
    }
  endgroup

  answer_cg    answer_cov = new();
  s1_leaf_cg   s1_leaf_cov = new();
  g_leaf_cg    g_leaf_cov = new();
  fence_cg     fence_cov = new();

  request_ctx_t request_ctx_q [PORTS][CORE_TAGS];
  xlate_ctx_t   walk_ctx_q    [MISS_QUEUE_DEPTH];

  // Contexts of accepted requests and walks
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < PORTS; port++) begin
      if (core_req_taken[port]) begin
        request_ctx_q[port][core_req[port].tag] <= request_ctx(core_req[port], regs_tlb_csr);
      end
    end
    if (l2_ptw_walk_taken) begin
      walk_ctx_q[l2_ptw_walk_req.index] <= l2_ptw_walk_req.ctx;
    end
  end

  // Sampling
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < PORTS; port++) begin
        if (core_resp_valid[port]) begin
          answer_cov.sample('{
              ctx: request_ctx_q[port][core_resp[port].tag],
              outcome: outcome_of(core_resp[port]),
              resp: core_resp[port]
          });
        end
      end

      if (ptw_l2_walk_valid && (ptw_l2_walk_resp.result.status == WALK_LEAF)
          && (walk_ctx_q[ptw_l2_walk_resp.index].s1_mode != S1_BARE)) begin
        s1_leaf_cov.sample(walk_ctx_q[ptw_l2_walk_resp.index].s1_mode,
                           ptw_l2_walk_resp.result.entry.s1_size,
                           ptw_l2_walk_resp.result.entry.size != ptw_l2_walk_resp.result.entry.s1_size);
      end

      if (pwc_g_fill_valid && (pwc_g_fill.g_mode != G_BARE)) begin
        g_leaf_cov.sample(pwc_g_fill.g_mode, pwc_g_fill.leaf.size);
      end

      if (core_fence_taken) begin
        fence_cov.sample(core_fence_req);
      end
    end
  end

endmodule

bind pgo_top pgo_range_cover u_range_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .core_req_taken   ({
      core_store_valid_i && core_store_ready_o,
      core_load_valid_i && core_load_ready_o,
      core_fetch_valid_i && core_fetch_ready_o
    }),
    .core_req         ({core_store_req_i, core_load_req_i, core_fetch_req_i}),
    .core_resp_valid  ({core_store_resp_valid_o, core_load_resp_valid_o, core_fetch_resp_valid_o}),
    .core_resp        ({core_store_resp_o, core_load_resp_o, core_fetch_resp_o}),
    .regs_tlb_csr     (regs_tlb_csr),
    .core_fence_taken (core_fence_valid_i && core_fence_ready_o),
    .core_fence_req   (core_fence_req_i),
    .l2_ptw_walk_taken(l2_ptw_walk_valid && ptw_l2_walk_ready),
    .l2_ptw_walk_req  (l2_ptw_walk_req),
    .ptw_l2_walk_valid(ptw_l2_walk_valid),
    .ptw_l2_walk_resp (ptw_l2_walk_resp),
    .pwc_g_fill_valid (u_ptw.g_fill_valid),
    .pwc_g_fill       (u_ptw.g_fill)
);
