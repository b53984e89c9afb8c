// Second-level TLB record layout and entry comparisons

package pgo_l2_pkg;

  import pgo_pkg::*;

  localparam int unsigned L2_SET_W = $clog2(L2_SETS);
  localparam int unsigned L2_WAY_W = $clog2(L2_WAYS);
  localparam int unsigned L2_RECORD_W = 144;
  localparam int unsigned L2_ROW_W = L2_WAYS * L2_RECORD_W;
  localparam int unsigned L2_LANES = 2;
  localparam int unsigned L2_PORTS = 2;
  localparam int unsigned L2_CHANNELS = 3;
  localparam int unsigned L2_CHANNEL_W = $clog2(L2_CHANNELS);
  localparam int unsigned L2_PORT_W = $clog2(L2_PORTS);
  localparam int unsigned SUPER_INDEX_W = $clog2(L2_SUPER_ENTRIES);

  // Sources of an SRAM port's pins: the 4 KiB and 64 KiB probe of each channel's oldest
  // request, the sweep's two next steps and the fill
  localparam int unsigned SOURCE_STEP = 2 * L2_CHANNELS;
  localparam int unsigned SOURCE_FILL = SOURCE_STEP + L2_PORTS;
  localparam int unsigned L2_SOURCES = SOURCE_FILL + 1;

  // Miss queue entries
  // A kept entry is free but held for one woken refused slot
  typedef enum logic [2:0] {
    MQ_FREE = 3'd0,
    MQ_WAIT = 3'd1,
    MQ_WALK = 3'd2,
    MQ_DONE = 3'd3,
    MQ_KEPT = 3'd4
  } mq_state_e;

  typedef struct packed {
    logic [VPN_W-1:0]      vpn;
    xlate_ctx_t            ctx;
    logic [ITLB_SLOTS-1:0]      itlb_slots;
    logic [PORT_DTLB_SLOTS-1:0] dtlb_slots;
  } mq_entry_t;

  // Entry as the RAM row holds it, enclaves included; the valid bit stays in flops
  localparam int unsigned L2_PAD_W = L2_RECORD_W - $bits(tlb_entry_t);

  typedef struct packed {
    logic [L2_PAD_W-1:0] pad;
    tlb_entry_t          entry;
  } l2_record_t;

  function automatic l2_record_t pack_record(tlb_entry_t entry);
    l2_record_t record;
    record.pad   = '0;
    record.entry = entry;
    return record;
  endfunction

  // The padding is never read; lint would flag its bits as unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlb_entry_t unpack_record(l2_record_t record);
    return record.entry;
  endfunction

  // Two entries of one page and size that some lookup would both match. A global
  // entry shares every address space of its context, so a fill of the page for any
  // of them replaces it, and the other way round.
  function automatic logic same_page_context(tlb_entry_t a, tlb_entry_t b);
    logic [VPN_W-1:0] mask;
    mask = size_mask(a.size);
    return (a.size == b.size)
        && ((a.vpn & ~mask) == (b.vpn & ~mask))
        && (a.enclave == b.enclave)
        && (a.virt == b.virt)
        && (a.s1_bare == b.s1_bare)
        && (a.g_bare == b.g_bare)
        && (!a.virt || (a.vmid == b.vmid))
        && (a.is_global || b.is_global || (a.asid == b.asid));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Set of an entry in the SRAM array: VPN[7:0] for 4 KiB pages, VPN[11:4] for 64 KiB pages
  function automatic logic [L2_SET_W-1:0] set_of(logic [L2_SET_W+3:0] vpn, page_size_e size);
    return (size == SIZE_64K) ? vpn[4+:L2_SET_W] : vpn[0+:L2_SET_W];
  endfunction

  // Tree pseudo-LRU over four ways: bit 0 picks the half, bits 1 and 2 the way in each half
  function automatic logic [2:0] plru_touch(logic [2:0] state, logic [L2_WAY_W-1:0] way);
    logic [2:0] next;
    next    = state;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [L2_WAY_W-1:0] plru_victim(logic [2:0] state);
    return state[0] ? {1'b1, state[2]} : {1'b0, state[1]};
  endfunction

endpackage
