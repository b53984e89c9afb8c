// Shared types and rules of the Poggio-MMU units

package pgo_pkg;

  // Address and identifier widths
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 40;
  localparam int unsigned GPA_W = 50;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned VPN_W = GPA_W - OFFSET_W;
  localparam int unsigned PPN_W = PA_W - OFFSET_W;
  localparam int unsigned ROOT_PPN_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VMID_W = 14;
  localparam int unsigned ENCLAVE_W = 6;
  localparam int unsigned KEY_W = 6;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CORE_TAG_W = 6;
  localparam int unsigned CAUSE_W = 5;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned ENCLAVES = 1 << ENCLAVE_W;

  // Ring
  localparam int unsigned NODE_W = 2;
  localparam int unsigned MAX_NODES = 1 << NODE_W;
  localparam int unsigned SEQ_W = 4;

  // Memory interface
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_USER_W = KEY_W;
  localparam int unsigned READ_TAG_W = 4;

  // Monitor interface
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Unit sizes
  // PGO_LAYOUT_SIZES shrinks the largest units so that each one can be laid
  // out alone under 40,000 cells. Every other build uses the full sizes.
  // The ports between the L1s and the L2 carry the full slot space at every
  // size (PORT_DTLB_SLOTS data-TLB slots), so that a unit has the same ports
  // in its layout as in the whole block: a data TLB with fewer miss slots
  // uses the lowest slot numbers of that space.
  localparam int unsigned PORT_DTLB_SLOTS = 8;
`ifdef PGO_LAYOUT_SIZES
  localparam int unsigned ITLB_ENTRIES = 16;
  localparam int unsigned DTLB_ENTRIES = 8;
  localparam int unsigned DTLB_SLOTS = 4;
`else
  localparam int unsigned ITLB_ENTRIES = 32;
  localparam int unsigned DTLB_ENTRIES = 48;
  localparam int unsigned DTLB_SLOTS = PORT_DTLB_SLOTS;
`endif
  localparam int unsigned ITLB_SLOTS = 4;
  // Slot space of the L1 ports, which the L2's miss queue serves whole
  localparam int unsigned L1_SLOTS = ITLB_SLOTS + PORT_DTLB_SLOTS;
  localparam int unsigned L1_SLOT_W = $clog2(L1_SLOTS);
  localparam int unsigned L2_SETS = 256;
  localparam int unsigned L2_WAYS = 4;
  localparam int unsigned L2_SUPER_ENTRIES = 64;
  localparam int unsigned MISS_QUEUE_DEPTH = 8;
  localparam int unsigned MQ_INDEX_W = $clog2(MISS_QUEUE_DEPTH);
`ifdef PGO_LAYOUT_SIZES
  localparam int unsigned WALKERS = 2;
  localparam int unsigned PWC_S1_ENTRIES = 8;
  localparam int unsigned PWC_G_ENTRIES = 16;
  localparam int unsigned OWN_CACHE_ENTRIES = 32;
`else
  localparam int unsigned WALKERS = 4;
  localparam int unsigned PWC_S1_ENTRIES = 32;
  localparam int unsigned PWC_G_ENTRIES = 64;
  localparam int unsigned OWN_CACHE_ENTRIES = 64;
`endif
  localparam int unsigned OWN_READS = 4;
  localparam int unsigned AXI_READS = 8;

  // Counted accesses at which the ports stop taking requests. With 234 counted, up to 21 more
  // can still come: the twelve miss slots and the nine requests accepted in the three cycles
  // that a count takes to reach the ports' ready registers.
  localparam int unsigned OUTSTANDING_LIMIT = 255 - 20;

  // Request kinds and modes
  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_AMO   = 2'd2,
    ACCESS_EXEC  = 2'd3
  } access_e;

  typedef enum logic {
    PRIV_U = 1'b0,
    PRIV_S = 1'b1
  } priv_e;

  typedef enum logic [1:0] {
    S1_BARE = 2'd0,
    S1_SV39 = 2'd1,
    S1_SV48 = 2'd2
  } s1_mode_e;

  typedef enum logic [1:0] {
    G_BARE   = 2'd0,
    G_SV39X4 = 2'd1,
    G_SV48X4 = 2'd2
  } g_mode_e;

  typedef enum logic [2:0] {
    SIZE_4K   = 3'd0,
    SIZE_64K  = 3'd1,
    SIZE_2M   = 3'd2,
    SIZE_1G   = 3'd3,
    SIZE_512G = 3'd4
  } page_size_e;

  typedef enum logic [1:0] {
    PBMT_PMA = 2'd0,
    PBMT_NC  = 2'd1,
    PBMT_IO  = 2'd2,
    PBMT_RSVD = 2'd3
  } pbmt_e;

  // satp and hgatp MODE field values
  localparam logic [3:0] SATP_MODE_BARE = 4'd0;
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  localparam logic [3:0] SATP_MODE_SV48 = 4'd9;

  // Exception codes as mcause takes them
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_ACCESS = 5'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_ACCESS = 5'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_ACCESS = 5'd7;
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_PAGE = 5'd12;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_PAGE = 5'd13;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_PAGE = 5'd15;
  localparam logic [CAUSE_W-1:0] CAUSE_FETCH_GUEST_PAGE = 5'd20;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_GUEST_PAGE = 5'd21;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_GUEST_PAGE = 5'd23;

  // Context CSRs
  typedef enum logic [2:0] {
    CSR_SATP     = 3'd0,
    CSR_VSATP    = 3'd1,
    CSR_HGATP    = 3'd2,
    CSR_MSTATUS  = 3'd3,
    CSR_VSSTATUS = 3'd4,
    CSR_MENVCFG  = 3'd5,
    CSR_HENVCFG  = 3'd6,
    CSR_ENCLAVE  = 3'd7
  } csr_select_e;

  // Bit positions of the fields taken from mstatus, vsstatus and the envcfg CSRs
  localparam int unsigned MSTATUS_SUM_BIT = 18;
  localparam int unsigned MSTATUS_MXR_BIT = 19;
  localparam int unsigned ENVCFG_PBMTE_BIT = 62;

  typedef struct packed {
    logic [VA_W-1:0] data;
    csr_select_e     select;
  } csr_write_t;

  // Legal copies of the CSRs, as pgo_regs holds them
  typedef struct packed {
    s1_mode_e                satp_mode;
    logic [ASID_W-1:0]       satp_asid;
    logic [ROOT_PPN_W-1:0]   satp_ppn;
    s1_mode_e                vsatp_mode;
    logic [ASID_W-1:0]       vsatp_asid;
    logic [ROOT_PPN_W-1:0]   vsatp_ppn;
    g_mode_e                 hgatp_mode;
    logic [VMID_W-1:0]       hgatp_vmid;
    logic [ROOT_PPN_W-1:0]   hgatp_ppn;
    logic                    mstatus_sum;
    logic                    mstatus_mxr;
    logic                    vsstatus_sum;
    logic                    vsstatus_mxr;
    logic                    menvcfg_pbmte;
    logic                    henvcfg_pbmte;
    logic [ENCLAVE_W-1:0]    enclave;
  } csr_state_t;

  // Translation context of one request, captured when it is accepted
  typedef struct packed {
    logic [ENCLAVE_W-1:0]  enclave;
    logic                  virt;
    priv_e                 priv;
    s1_mode_e              s1_mode;
    logic [ASID_W-1:0]     asid;
    logic [ROOT_PPN_W-1:0] s1_root;
    g_mode_e               g_mode;
    logic [VMID_W-1:0]     vmid;
    logic [ROOT_PPN_W-1:0] g_root;
    logic                  sum;
    logic                  mxr_s1;
    logic                  mxr_g;
    logic                  pbmte_s1;
    logic                  pbmte_g;
  } xlate_ctx_t;

  // Core translation port
  typedef struct packed {
    logic [CORE_TAG_W-1:0] tag;
    logic [VA_W-1:0]       vaddr;
    priv_e                 priv;
    logic                  virt;
    access_e               access;
    logic                  hlvx;
  } xlate_req_t;

  typedef struct packed {
    logic [ENCLAVE_W-1:0] enclave;
    logic [EPOCH_W-1:0]   epoch;
  } epoch_tag_t;

  typedef struct packed {
    logic [CORE_TAG_W-1:0] tag;
    logic                  fault;
    logic [PA_W-1:0]       paddr;
    logic [KEY_W-1:0]      key;
    pbmt_e                 pbmt;
    epoch_tag_t            epoch_tag;
    logic [CAUSE_W-1:0]    cause;
    logic [VA_W-1:0]       tval;
    logic                  gpa_valid;
    logic [GPA_W-1:0]      gpa;
    logic                  implicit;
  } xlate_resp_t;

  // Ownership
  typedef enum logic [1:0] {
    OWN_STATE_PRIVATE      = 2'd0,
    OWN_STATE_SHARED_READ  = 2'd1,
    OWN_STATE_SHARED_WRITE = 2'd2,
    OWN_STATE_RSVD         = 2'd3
  } own_state_e;

  // Page entry in memory: [15] owned, [14:9] owner enclave, [8:7] state, [6] reserved, [5:0] key
  typedef struct packed {
    logic                 owned;
    logic [ENCLAVE_W-1:0] owner;
    own_state_e           state;
    logic                 reserved;
    logic [KEY_W-1:0]     key;
  } own_page_entry_t;

  // Region descriptor kinds, in bits [1:0] of the 64-bit descriptor
  typedef enum logic [1:0] {
    REGION_INVALID = 2'd0,
    REGION_UNIFORM = 2'd1,
    REGION_TABLE   = 2'd2,
    REGION_RSVD    = 2'd3
  } region_kind_e;

  typedef enum logic [1:0] {
    CHECK_DATA     = 2'd0,
    CHECK_S1_TABLE = 2'd1,
    CHECK_G_TABLE  = 2'd2
  } own_check_e;

  typedef struct packed {
    logic read;
    logic write;
    logic execute;
  } own_rights_t;

  typedef struct packed {
    logic [READ_TAG_W-1:0] tag;
    logic [PPN_W-1:0]      ppn;
    logic [ENCLAVE_W-1:0]  enclave;
    own_check_e            kind;
  } own_req_t;

  // Largest page that one ownership answer covers
  typedef enum logic [1:0] {
    GRANULE_4K  = 2'd0,
    GRANULE_2M  = 2'd1,
    GRANULE_ANY = 2'd2
  } own_granule_e;

  typedef struct packed {
    logic [READ_TAG_W-1:0] tag;
    own_page_entry_t       entry;
    own_granule_e          granule;
    logic                  error;
  } own_resp_t;

  // Rights of a requester on a page, from its entry
  function automatic own_rights_t own_rights(own_page_entry_t entry, logic [ENCLAVE_W-1:0] requester);
    own_rights_t rights;
    rights = '0;
    if (entry.owned) begin
      if (entry.owner == requester) begin
        rights = '{read: 1'b1, write: 1'b1, execute: 1'b1};
      end else if (entry.state == OWN_STATE_SHARED_READ) begin
        rights = '{read: 1'b1, write: 1'b0, execute: 1'b0};
      end else if (entry.state == OWN_STATE_SHARED_WRITE) begin
        rights = '{read: 1'b1, write: 1'b1, execute: 1'b0};
      end
    end
    return rights;
  endfunction

  // A table page passes when its owner is the one the table kind needs
  function automatic logic own_table_ok(own_page_entry_t entry, own_check_e kind,
                                        logic [ENCLAVE_W-1:0] requester);
    logic [ENCLAVE_W-1:0] needed;
    needed = (kind == CHECK_G_TABLE) ? '0 : requester;
    return entry.owned && (entry.state != OWN_STATE_RSVD) && (entry.owner == needed);
  endfunction

  // Memory reads
  typedef struct packed {
    logic [READ_TAG_W-1:0] tag;
    logic [PA_W-1:0]       addr;
    logic [KEY_W-1:0]      key;
  } read_req_t;

  typedef struct packed {
    logic [READ_TAG_W-1:0] tag;
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
  } read_resp_t;

  // Log burst
  localparam int unsigned LOG_BEATS = 4;

  typedef struct packed {
    logic [PA_W-1:0]                     addr;
    logic [LOG_BEATS*AXI_DATA_W-1:0]     data;
  } log_write_t;

  // TLB entry, as the L1s hold it and the L2 returns it
  typedef struct packed {
    logic [VPN_W-1:0]     vpn;
    page_size_e           size;
    page_size_e           s1_size;
    logic [ENCLAVE_W-1:0] enclave;
    logic                 virt;
    logic                 s1_bare;
    logic                 g_bare;
    logic [ASID_W-1:0]    asid;
    logic                 is_global;
    logic [VMID_W-1:0]    vmid;
    logic [PPN_W-1:0]     ppn;
    logic                 s1_read;
    logic                 s1_write;
    logic                 s1_execute;
    logic                 s1_user;
    logic                 s1_dirty;
    logic                 g_read;
    logic                 g_write;
    logic                 g_execute;
    logic                 g_dirty;
    pbmt_e                pbmt;
    logic [ENCLAVE_W-1:0] owner;
    logic                 owned;
    own_state_e           own_state;
    own_rights_t          rights;
    logic [KEY_W-1:0]     key;
  } tlb_entry_t;

  // Walk result, independent of the access type
  typedef enum logic [1:0] {
    WALK_LEAF        = 2'd0,
    WALK_PAGE_FAULT  = 2'd1,
    WALK_GUEST_FAULT = 2'd2,
    WALK_ACCESS_FAULT = 2'd3
  } walk_status_e;

  typedef struct packed {
    walk_status_e         status;
    logic                 implicit;
    logic                 own_denied;
    logic                 g_stage;
    logic [LEVEL_W-1:0]   level;
    logic [GPA_W-1:0]     gpa;
    logic [PPN_W-1:0]     table_ppn;
    logic                 s1_leaf;
    logic                 g_leaf;
    tlb_entry_t           entry;
  } walk_result_t;

  // L1 to L2
  typedef struct packed {
    logic                 dtlb;
    logic [L1_SLOT_W-1:0] slot;
    logic [VPN_W-1:0]     vpn;
    xlate_ctx_t           ctx;
    logic                 force_walk;
  } l2_req_t;

  typedef enum logic [1:0] {
    L2_HIT     = 2'd0,
    L2_QUEUED  = 2'd1,
    L2_REFUSED = 2'd2,
    L2_STALE   = 2'd3
  } l2_status_e;

  // One L1 slot, for the compare cycle and the wake-up
  typedef struct packed {
    logic                 dtlb;
    logic [L1_SLOT_W-1:0] slot;
  } l2_slot_t;

  // Answer to one lookup in its answer cycle
  typedef struct packed {
    logic                 dtlb;
    logic [L1_SLOT_W-1:0] slot;
    l2_status_e           status;
    tlb_entry_t           entry;
  } l2_lookup_resp_t;

  // Slots that a walk result reaches
  typedef struct packed {
    logic [ITLB_SLOTS-1:0]      itlb_slots;
    logic [PORT_DTLB_SLOTS-1:0] dtlb_slots;
  } l2_slots_t;

  // Walk completion, to every L1 slot in the masks
  typedef struct packed {
    logic [ITLB_SLOTS-1:0]      itlb_slots;
    logic [PORT_DTLB_SLOTS-1:0] dtlb_slots;
    walk_result_t          result;
  } l2_walk_resp_t;

  // Miss queue to walkers
  typedef struct packed {
    logic [MQ_INDEX_W-1:0] index;
    logic [VPN_W-1:0]      vpn;
    xlate_ctx_t            ctx;
  } walk_req_t;

  typedef struct packed {
    logic [MQ_INDEX_W-1:0] index;
    walk_result_t          result;
  } walk_resp_t;

  // Fences from the core
  typedef enum logic [2:0] {
    FENCE_SFENCE_VMA   = 3'd0,
    FENCE_HFENCE_VVMA  = 3'd1,
    FENCE_HFENCE_GVMA  = 3'd2,
    FENCE_SINVAL_VMA   = 3'd3,
    FENCE_HINVAL_VVMA  = 3'd4,
    FENCE_HINVAL_GVMA  = 3'd5,
    FENCE_W_INVAL      = 3'd6,
    FENCE_INVAL_IR     = 3'd7
  } fence_kind_e;

  typedef struct packed {
    fence_kind_e       kind;
    logic              virt;
    logic              addr_valid;
    logic [VA_W-1:0]   addr;
    logic              id_valid;
    logic [ASID_W-1:0] id;
    logic [VMID_W-1:0] vmid;
  } fence_req_t;

  // Invalidation command to every array
  typedef struct packed {
    logic              virt;
    logic              g_stage;
    logic              addr_valid;
    logic [VPN_W-1:0]  vpn;
    logic              asid_valid;
    logic [ASID_W-1:0] asid;
    logic              vmid_valid;
    logic [VMID_W-1:0] vmid;
  } inval_t;

  // Bump broadcast
  typedef struct packed {
    logic [ENCLAVE_W-1:0] enclave;
  } bump_t;

  // Ring
  typedef enum logic [1:0] {
    RING_EMPTY    = 2'd0,
    RING_COMMAND  = 2'd1,
    RING_ACK      = 2'd2,
    RING_ANNOUNCE = 2'd3
  } ring_kind_e;

  typedef struct packed {
    ring_kind_e           kind;
    logic [NODE_W-1:0]    initiator;
    logic [NODE_W-1:0]    responder;
    logic [SEQ_W-1:0]     seq;
    logic [ENCLAVE_W-1:0] enclave;
  } ring_msg_t;

  // Monitor commands and status
  typedef struct packed {
    logic [ENCLAVE_W-1:0] enclave;
    logic                 scope_all;
  } shootdown_cmd_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic timeout;
  } sd_status_t;

  typedef struct packed {
    logic             enable;
    logic [PA_W-1:0]  base;
    logic [PA_W-1:0]  limit;
  } own_config_t;

  localparam int unsigned LOG_INDEX_W = 16;

  typedef struct packed {
    logic [PA_W-1:0]        base;
    logic [LOG_INDEX_W-1:0] size;
    logic [LOG_INDEX_W-1:0] tail;
  } log_config_t;

  typedef struct packed {
    logic [LOG_INDEX_W-1:0] head;
    logic [LOG_INDEX_W-1:0] overflow;
    logic                   write_error;
  } log_status_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [COUNT_W-1:0] current;
    logic [COUNT_W-1:0] previous;
  } epoch_readback_t;

  // Ownership-violation log record, 32 bytes
  typedef struct packed {
    logic [ENCLAVE_W-1:0] requester;
    logic [ENCLAVE_W-1:0] owner;
    logic                 owned;
    own_state_e           state;
    access_e              access;
    logic                 table_page;
    logic                 g_stage;
    logic [VA_W-1:0]      vaddr;
    logic [GPA_W-1:0]     gpa;
    logic [PA_W-1:0]      paddr;
  } log_record_t;

  // Page number bits that a page of a given size ignores
  function automatic logic [VPN_W-1:0] size_mask(page_size_e size);
    logic [VPN_W-1:0] mask;
    case (size)
      SIZE_64K:  mask = VPN_W'(4'hf);
      SIZE_2M:   mask = VPN_W'(9'h1ff);
      SIZE_1G:   mask = VPN_W'(18'h3ffff);
      SIZE_512G: mask = VPN_W'(27'h7ffffff);
      default:   mask = '0;
    endcase
    return mask;
  endfunction

  // Page number of a request at 4 KiB granularity
  function automatic logic [VPN_W-1:0] vpn_of(logic [VA_W-1:0] vaddr);
    return vaddr[OFFSET_W+:VPN_W];
  endfunction

  // Context of a request from the CSR copies
  function automatic xlate_ctx_t make_ctx(csr_state_t csr, logic virt, priv_e priv);
    xlate_ctx_t ctx;
    ctx.enclave  = csr.enclave;
    ctx.virt     = virt;
    ctx.priv     = priv;
    ctx.s1_mode  = virt ? csr.vsatp_mode : csr.satp_mode;
    ctx.asid     = virt ? csr.vsatp_asid : csr.satp_asid;
    ctx.s1_root  = virt ? csr.vsatp_ppn : csr.satp_ppn;
    ctx.g_mode   = virt ? csr.hgatp_mode : G_BARE;
    ctx.vmid     = virt ? csr.hgatp_vmid : '0;
    ctx.g_root   = virt ? csr.hgatp_ppn : '0;
    ctx.sum      = virt ? csr.vsstatus_sum : csr.mstatus_sum;
    ctx.mxr_s1   = csr.mstatus_mxr | (virt & csr.vsstatus_mxr);
    ctx.mxr_g    = csr.mstatus_mxr;
    ctx.pbmte_s1 = virt ? (csr.henvcfg_pbmte & csr.menvcfg_pbmte) : csr.menvcfg_pbmte;
    ctx.pbmte_g  = csr.menvcfg_pbmte;
    return ctx;
  endfunction

  // Two captured contexts that one walk serves. The privilege travels in the context for the
  // permission check, but it is a field of the request and no walk reads it.
  function automatic logic same_context(xlate_ctx_t first, xlate_ctx_t second);
    xlate_ctx_t first_walk;
    xlate_ctx_t second_walk;
    first_walk       = first;
    second_walk      = second;
    first_walk.priv  = PRIV_U;
    second_walk.priv = PRIV_U;
    return first_walk == second_walk;
  endfunction

  // Entry tag match for a lookup
  function automatic logic entry_match(tlb_entry_t entry, logic [VPN_W-1:0] vpn, xlate_ctx_t ctx);
    logic [VPN_W-1:0] mask;
    mask = size_mask(entry.size);
    return ((entry.vpn & ~mask) == (vpn & ~mask))
        && (entry.enclave == ctx.enclave)
        && (entry.virt == ctx.virt)
        && (entry.s1_bare == (ctx.s1_mode == S1_BARE))
        && (entry.g_bare == (ctx.g_mode == G_BARE))
        && (!ctx.virt || (entry.vmid == ctx.vmid))
        && (entry.is_global || (entry.asid == ctx.asid));
  endfunction

  // Entry match for an invalidation; more than asked is allowed, less is a bug
  function automatic logic inval_match(tlb_entry_t entry, inval_t inval);
    logic [VPN_W-1:0] mask;
    logic             addr_hit;
    logic             asid_hit;
    logic             vmid_hit;
    mask     = size_mask(entry.s1_size);
    addr_hit = !inval.addr_valid || ((entry.vpn & ~mask) == (inval.vpn & ~mask));
    asid_hit = !inval.asid_valid || (!entry.is_global && (entry.asid == inval.asid));
    vmid_hit = !inval.vmid_valid || (entry.vmid == inval.vmid);
    if (inval.g_stage) begin
      return entry.virt && vmid_hit;
    end
    return (entry.virt == inval.virt) && (!inval.virt || vmid_hit) && addr_hit && asid_hit;
  endfunction

  // Entry match for a bump of one enclave
  function automatic logic bump_match(tlb_entry_t entry, bump_t bump);
    return (entry.owner == bump.enclave) || (entry.enclave == bump.enclave);
  endfunction

  // Walk, completion or refill context covered by an invalidation; the address is ignored
  function automatic logic inval_covers_ctx(xlate_ctx_t ctx, inval_t inval);
    logic asid_hit;
    logic vmid_hit;
    asid_hit = !inval.asid_valid || (ctx.asid == inval.asid);
    vmid_hit = !inval.vmid_valid || (ctx.vmid == inval.vmid);
    if (inval.g_stage) begin
      return ctx.virt && vmid_hit;
    end
    return (ctx.virt == inval.virt) && (!inval.virt || vmid_hit) && asid_hit;
  endfunction

  // Walk context made stale by a bump; a host bump makes nothing stale
  function automatic logic bump_covers_ctx(xlate_ctx_t ctx, bump_t bump);
    return (bump.enclave != '0) && (ctx.enclave == bump.enclave);
  endfunction

  // Exception code of a fault kind for an access type
  function automatic logic [CAUSE_W-1:0] fault_cause(walk_status_e status, access_e access);
    logic [CAUSE_W-1:0] cause;
    case (status)
      WALK_PAGE_FAULT: begin
        cause = (access == ACCESS_EXEC) ? CAUSE_FETCH_PAGE :
                (access == ACCESS_LOAD) ? CAUSE_LOAD_PAGE : CAUSE_STORE_PAGE;
      end
      WALK_GUEST_FAULT: begin
        cause = (access == ACCESS_EXEC) ? CAUSE_FETCH_GUEST_PAGE :
                (access == ACCESS_LOAD) ? CAUSE_LOAD_GUEST_PAGE : CAUSE_STORE_GUEST_PAGE;
      end
      default: begin
        cause = (access == ACCESS_EXEC) ? CAUSE_FETCH_ACCESS :
                (access == ACCESS_LOAD) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
      end
    endcase
    return cause;
  endfunction

  // Virtual address fits the request's translation mode; otherwise the L1 slot answers the range fault
  function automatic logic vaddr_in_range(logic [VA_W-1:0] vaddr, xlate_ctx_t ctx);
    logic in_range;
    case (ctx.s1_mode)
      S1_SV39: in_range = (vaddr[VA_W-1:38] == '0) || (vaddr[VA_W-1:38] == '1);
      S1_SV48: in_range = (vaddr[VA_W-1:47] == '0) || (vaddr[VA_W-1:47] == '1);
      default: begin
        case (ctx.g_mode)
          G_SV39X4: in_range = (vaddr[VA_W-1:41] == '0);
          G_SV48X4: in_range = (vaddr[VA_W-1:50] == '0);
          default:  in_range = (vaddr[VA_W-1:PA_W] == '0);
        endcase
      end
    endcase
    return in_range;
  endfunction

  // Physical address of a hit
  function automatic logic [PA_W-1:0] entry_paddr(tlb_entry_t entry, logic [VA_W-1:0] vaddr);
    logic [PPN_W-1:0] mask;
    logic [PPN_W-1:0] ppn;
    mask = PPN_W'(size_mask(entry.size));
    ppn  = (entry.ppn & ~mask) | (vaddr[OFFSET_W+:PPN_W] & mask);
    return {ppn, vaddr[OFFSET_W-1:0]};
  endfunction

  // Stage-1 permission of one access, with privilege, SUM and MXR
  function automatic logic s1_allows(tlb_entry_t entry, access_e access, logic hlvx,
                                     xlate_ctx_t ctx);
    logic s1_ok;
    case (access)
      ACCESS_EXEC: s1_ok = entry.s1_execute;
      ACCESS_LOAD: s1_ok = hlvx ? entry.s1_execute : (entry.s1_read || (ctx.mxr_s1 && entry.s1_execute));
      default:     s1_ok = entry.s1_write && entry.s1_dirty;
    endcase
    if (ctx.priv == PRIV_U) begin
      s1_ok = s1_ok && entry.s1_user;
    end else if (entry.s1_user) begin
      s1_ok = s1_ok && ctx.sum && (access != ACCESS_EXEC);
    end
    return s1_ok || entry.s1_bare;
  endfunction

  // G-stage permission of one access, every access checked as a user access
  function automatic logic g_allows(tlb_entry_t entry, access_e access, logic hlvx,
                                    xlate_ctx_t ctx);
    logic g_ok;
    case (access)
      ACCESS_EXEC: g_ok = entry.g_execute;
      ACCESS_LOAD: g_ok = hlvx ? entry.g_execute : (entry.g_read || (ctx.mxr_g && entry.g_execute));
      default:     g_ok = entry.g_write && entry.g_dirty;
    endcase
    return g_ok || entry.g_bare;
  endfunction

  // Permission check of one access against an entry: WALK_LEAF when it passes
  function automatic walk_status_e entry_check(tlb_entry_t entry, access_e access, logic hlvx,
                                               xlate_ctx_t ctx);
    logic         s1_ok;
    logic         g_ok;
    logic         own_ok;
    walk_status_e status;

    s1_ok = s1_allows(entry, access, hlvx, ctx);
    g_ok  = g_allows(entry, access, hlvx, ctx);

    // Ownership of the data page
    case (access)
      ACCESS_EXEC: own_ok = entry.rights.execute;
      ACCESS_LOAD: own_ok = entry.rights.read;
      default:     own_ok = entry.rights.write;
    endcase

    if (!s1_ok) begin
      status = WALK_PAGE_FAULT;
    end else if (!g_ok) begin
      status = WALK_GUEST_FAULT;
    end else if (!own_ok) begin
      status = WALK_ACCESS_FAULT;
    end else begin
      status = WALK_LEAF;
    end
    return status;
  endfunction

  // Answer of one waiting request to a walk result. A fault found after the stage-1 leaf
  // (or after the G-stage leaf) yields to a permission failure of the earlier stage, because
  // the privileged architecture checks each leaf's permissions before it goes on.
  function automatic walk_status_e result_check(walk_result_t result, access_e access,
                                                logic hlvx, xlate_ctx_t ctx);
    walk_status_e status;
    if (result.status == WALK_LEAF) begin
      status = entry_check(result.entry, access, hlvx, ctx);
    end else if (result.s1_leaf && !s1_allows(result.entry, access, hlvx, ctx)) begin
      status = WALK_PAGE_FAULT;
    end else if (result.g_leaf && !g_allows(result.entry, access, hlvx, ctx)) begin
      status = WALK_GUEST_FAULT;
    end else begin
      status = result.status;
    end
    return status;
  endfunction

endpackage
