// Walker-internal types and PTE rules, shared by pgo_ptw, its walkers and pgo_pwc

package pgo_ptw_pkg;
  import pgo_pkg::*;

  // The functions below take whole PTEs, answers and contexts and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned VPN_PART_W = 9;
  localparam int unsigned PTE_INDEX_W = 9;
  localparam int unsigned WALKER_W = $clog2(WALKERS);
  localparam int unsigned SLOTS = MISS_QUEUE_DEPTH;
  localparam int unsigned OWN_REQUESTERS = WALKERS + SLOTS;
  localparam int unsigned PWC_TAG_VPN_W = 27;
  localparam int unsigned PWC_TAG_VPN_LSB = 9;

  // Page-table entry, as read from memory
  typedef struct packed {
    logic                 napot;
    pbmt_e                pbmt;
    logic [6:0]           reserved;
    logic [PTE_PPN_W-1:0] ppn;
    logic [1:0]           rsw;
    logic                 dirty;
    logic                 accessed;
    logic                 is_global;
    logic                 user;
    logic                 execute;
    logic                 write;
    logic                 read;
    logic                 valid;
  } pte_t;

  typedef enum logic [1:0] {
    PTE_FAULT   = 2'd0,
    PTE_POINTER = 2'd1,
    PTE_LEAF    = 2'd2
  } pte_kind_e;

  typedef enum logic {
    LOOKUP_S1 = 1'b0,
    LOOKUP_G  = 1'b1
  } lookup_kind_e;

  // One G-stage leaf mapping, as the G-stage cache holds it
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    logic             read;
    logic             write;
    logic             execute;
    logic             dirty;
    pbmt_e            pbmt;
  } g_leaf_t;

  // Walk cache lookup, from one walker
  typedef struct packed {
    lookup_kind_e         kind;
    logic [WALKER_W-1:0]  walker;
    logic [ENCLAVE_W-1:0] enclave;
    logic                 virt;
    logic [ASID_W-1:0]    asid;
    logic [VMID_W-1:0]    vmid;
    s1_mode_e             s1_mode;
    g_mode_e              g_mode;
    logic [VPN_W-1:0]     vpn;
  } pwc_lookup_t;

  // Walk cache answer; ppn is the host page of the looked-up guest page for a G-stage hit
  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic                hit;
    logic [LEVEL_W-1:0]  level;
    logic [PPN_W-1:0]    table_ppn;
    logic [KEY_W-1:0]    key;
    logic                is_global;
    g_leaf_t             leaf;
  } pwc_resp_t;

  // Stage-1 non-leaf cache entry: the table at level reached by the VPN bits above it
  typedef struct packed {
    logic [ENCLAVE_W-1:0]     enclave;
    logic                     virt;
    logic [ASID_W-1:0]        asid;
    logic [VMID_W-1:0]        vmid;
    s1_mode_e                 s1_mode;
    g_mode_e                  g_mode;
    logic [LEVEL_W-1:0]       level;
    logic [PWC_TAG_VPN_W-1:0] vpn;
    logic [PPN_W-1:0]         table_ppn;
    logic [KEY_W-1:0]         key;
    logic                     is_global;
  } pwc_s1_entry_t;

  // G-stage cache entry
  typedef struct packed {
    logic [ENCLAVE_W-1:0] enclave;
    logic [VMID_W-1:0]    vmid;
    g_mode_e              g_mode;
    logic [VPN_W-1:0]     gppn;
    g_leaf_t              leaf;
  } pwc_g_entry_t;

  // Stage-1 leaf of a finished walk
  typedef struct packed {
    page_size_e         size;
    logic [LEVEL_W-1:0] level;
    logic               read;
    logic               write;
    logic               execute;
    logic               user;
    logic               dirty;
    logic               is_global;
    pbmt_e              pbmt;
  } s1_leaf_t;

  // Fault found by a walker; the owner fields are those of a denied table page
  typedef struct packed {
    walk_status_e         status;
    logic                 implicit;
    logic                 own_denied;
    logic                 g_stage;
    logic [LEVEL_W-1:0]   level;
    logic [GPA_W-1:0]     gpa;
    logic [PPN_W-1:0]     table_ppn;
    logic [ENCLAVE_W-1:0] owner;
    logic                 owned;
    own_state_e           own_state;
  } walk_fault_t;

  // Walk handed from a walker to its completion slot
  typedef struct packed {
    walk_req_t        req;
    logic             fault;
    walk_fault_t      fault_info;
    logic [VPN_W-1:0] gppn;
    logic [PPN_W-1:0] ppn;
    logic             s1_reached;
    s1_leaf_t         s1_leaf;
    logic             g_reached;
    g_leaf_t          g_leaf;
  } handover_t;

  function automatic page_size_e level_size(logic [LEVEL_W-1:0] level);
    page_size_e size;
    case (level)
      2'd0:    size = SIZE_4K;
      2'd1:    size = SIZE_2M;
      2'd2:    size = SIZE_1G;
      default: size = SIZE_512G;
    endcase
    return size;
  endfunction

  function automatic logic [LEVEL_W-1:0] s1_top_level(s1_mode_e mode);
    return (mode == S1_SV48) ? 2'd3 : 2'd2;
  endfunction

  function automatic logic [LEVEL_W-1:0] g_top_level(g_mode_e mode);
    return (mode == G_SV48X4) ? 2'd3 : 2'd2;
  endfunction

  // Classification of a PTE at one level; every reserved encoding is a fault
  function automatic pte_kind_e pte_decode(pte_t pte, logic [LEVEL_W-1:0] level, logic g_stage,
                                           logic pbmte);
    logic      leaf;
    logic      misaligned;
    pte_kind_e kind;

    leaf = pte.read || pte.execute;
    case (level)
      2'd0:    misaligned = 1'b0;
      2'd1:    misaligned = pte.ppn[8:0] != '0;
      2'd2:    misaligned = pte.ppn[17:0] != '0;
      default: misaligned = pte.ppn[26:0] != '0;
    endcase

    if (!pte.valid || (pte.write && !pte.read) || (pte.reserved != '0)
        || ((pte.pbmt != PBMT_PMA) && !pbmte)) begin
      kind = PTE_FAULT;
    end else if (!leaf) begin
      if (pte.dirty || pte.accessed || pte.user || pte.napot || (pte.pbmt != PBMT_PMA)
          || (level == '0)) begin
        kind = PTE_FAULT;
      end else begin
        kind = PTE_POINTER;
      end
    end else if ((pte.pbmt == PBMT_RSVD) || !pte.accessed || (g_stage && !pte.user)
                 || misaligned) begin
      kind = PTE_FAULT;
    end else if (pte.napot && ((level != '0) || (pte.ppn[3:0] != 4'b1000))) begin
      kind = PTE_FAULT;
    end else begin
      kind = PTE_LEAF;
    end
    return kind;
  endfunction

  // Output page of a leaf for the input page number: superpage and NAPOT bits come from the input
  function automatic logic [PTE_PPN_W-1:0] leaf_ppn(pte_t pte, logic [LEVEL_W-1:0] level,
                                                    logic [PTE_PPN_W-1:0] page);
    logic [PTE_PPN_W-1:0] mask;
    case (level)
      2'd0:    mask = pte.napot ? PTE_PPN_W'(4'hf) : '0;
      2'd1:    mask = PTE_PPN_W'(9'h1ff);
      2'd2:    mask = PTE_PPN_W'(18'h3ffff);
      default: mask = PTE_PPN_W'(27'h7ffffff);
    endcase
    return (pte.ppn & ~mask) | (page & mask);
  endfunction

  function automatic page_size_e leaf_size(pte_t pte, logic [LEVEL_W-1:0] level);
    return ((level == '0) && pte.napot) ? SIZE_64K : level_size(level);
  endfunction

  function automatic page_size_e size_min(page_size_e a, page_size_e b);
    return (a < b) ? a : b;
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
                                         own_page_entry_t entry);
    walk_fault_t fault;
    fault           = make_fault(WALK_ACCESS_FAULT, implicit, 1'b1, g_stage, level, gpa, table_ppn);
    fault.owner     = entry.owner;
    fault.owned     = entry.owned;
    fault.own_state = entry.state;
    return fault;
  endfunction

  // Guest page numbers that the G-stage mode cannot hold
  function automatic logic gppn_too_wide(logic [PTE_PPN_W-1:29] page, g_mode_e mode);
    return (mode == G_SV48X4) ? (page[PTE_PPN_W-1:38] != '0) : (page != '0);
  endfunction

  // Walk result from a handed-over walk, before the data page check. A fault keeps the stage
  // fields of each leaf that the walk reached, so that the L1 can put a leaf's permission
  // failure ahead of the fault.
  function automatic walk_result_t walk_result(handover_t walk);
    walk_result_t result;
    page_size_e   s1_limit;
    page_size_e   g_limit;
    xlate_ctx_t   ctx;

    ctx                  = walk.req.ctx;
    result               = '0;
    result.entry.vpn     = walk.req.vpn;
    result.entry.enclave = ctx.enclave;
    result.entry.virt    = ctx.virt;
    result.entry.s1_bare = ctx.s1_mode == S1_BARE;
    result.entry.g_bare  = ctx.g_mode == G_BARE;
    result.entry.asid    = ctx.asid;
    result.entry.vmid    = ctx.vmid;

    // Stage fields as far as the walk got
    result.s1_leaf       = walk.s1_reached;
    result.g_leaf        = walk.g_reached;
    if (walk.s1_reached) begin
      result.entry.s1_size    = walk.s1_leaf.size;
      result.entry.s1_read    = walk.s1_leaf.read;
      result.entry.s1_write   = walk.s1_leaf.write;
      result.entry.s1_execute = walk.s1_leaf.execute;
      result.entry.s1_user    = walk.s1_leaf.user;
      result.entry.s1_dirty   = walk.s1_leaf.dirty;
    end
    if (walk.g_reached) begin
      result.entry.g_read    = walk.g_leaf.read;
      result.entry.g_write   = walk.g_leaf.write;
      result.entry.g_execute = walk.g_leaf.execute;
      result.entry.g_dirty   = walk.g_leaf.dirty;
    end

    if (walk.fault) begin
      result.status          = walk.fault_info.status;
      result.implicit        = walk.fault_info.implicit;
      result.own_denied      = walk.fault_info.own_denied;
      result.g_stage         = walk.fault_info.g_stage;
      result.level           = walk.fault_info.level;
      result.gpa             = walk.fault_info.gpa;
      result.table_ppn       = walk.fault_info.table_ppn;

      // The L1 logs a table-page denial with these, as it does a data-page denial
      result.entry.owner     = walk.fault_info.owner;
      result.entry.owned     = walk.fault_info.owned;
      result.entry.own_state = walk.fault_info.own_state;
    end else begin
      s1_limit = (ctx.s1_mode == S1_BARE) ? SIZE_512G : walk.s1_leaf.size;
      g_limit = (ctx.g_mode == G_BARE) ? SIZE_512G : walk.g_leaf.size;
      result.status = WALK_LEAF;
      result.level = walk.s1_leaf.level;
      result.gpa = {walk.gppn, {OFFSET_W{1'b0}}};
      result.entry.size = size_min(s1_limit, g_limit);
      result.entry.is_global = walk.s1_leaf.is_global;
      result.entry.ppn = walk.ppn;
      result.entry.pbmt = (walk.s1_leaf.pbmt != PBMT_PMA) ? walk.s1_leaf.pbmt : walk.g_leaf.pbmt;
    end
    return result;
  endfunction

  // Leaf result completed with the ownership answer of its data page
  function automatic walk_result_t own_result(walk_result_t leaf, own_resp_t own);
    walk_result_t result;
    page_size_e   own_limit;

    case (own.granule)
      GRANULE_4K: own_limit = SIZE_4K;
      GRANULE_2M: own_limit = SIZE_2M;
      default:    own_limit = SIZE_512G;
    endcase

    result                 = leaf;
    result.entry.size      = size_min(leaf.entry.size, own_limit);
    result.entry.owner     = own.entry.owner;
    result.entry.owned     = own.entry.owned;
    result.entry.own_state = own.entry.state;
    result.entry.rights    = own_rights(own.entry, leaf.entry.enclave);
    result.entry.key       = own.entry.key;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
