// Miss path of a first-level TLB: the miss slots and the fill ports that follow them
//
// The slots offer misses to the L2 and answer them, and the fill ports write the L2 hits and
// walk results into the entry array. The slots' compare, walk and page outputs reach only the
// fill ports, so the pair has a small boundary, which the mutant miters rely on.

module pgo_l1_miss
  import pgo_pkg::*;
#(
    parameter  int unsigned SLOTS    = 4,
    parameter  int unsigned PORTS    = 1,
    parameter  int unsigned CHANNELS = 1,
    parameter  int unsigned WRITES   = 1,
    parameter  bit          IS_DTLB  = 1'b0,
    localparam int unsigned PROBES   = CHANNELS + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation from the lookup stage, and answers
    input  logic        [PORTS-1:0]                alloc_valid_i,
    input  xlate_req_t  [PORTS-1:0]                alloc_req_i,
    input  xlate_ctx_t  [PORTS-1:0]                alloc_ctx_i,
    input  logic        [PORTS-1:0]                alloc_force_walk_i,
    input  logic        [PORTS-1:0]                alloc_out_of_range_i,
    output logic        [PORTS-1:0]                port_free_next_o,
    output logic        [PORTS-1:0]                port_due_next_o,
    output logic        [PORTS-1:0]                answer_valid_o,
    output xlate_resp_t [PORTS-1:0]                answer_o,
    output logic        [PORTS-1:0][ENCLAVE_W-1:0] answer_enclave_o,
    output logic        [PORTS-1:0]                answer_log_valid_o,
    output log_record_t [PORTS-1:0]                answer_log_o,

    // Second level
    output logic            [CHANNELS-1:0] l2_req_valid_o,
    input  logic            [CHANNELS-1:0] l2_req_ready_i,
    output l2_req_t         [CHANNELS-1:0] l2_req_o,
    input  logic            [         1:0] l2_compare_valid_i,
    input  l2_slot_t        [         1:0] l2_compare_i,
    input  logic            [         1:0] l2_lookup_valid_i,
    input  l2_lookup_resp_t [         1:0] l2_lookup_resp_i,
    input  logic                           l2_announce_valid_i,
    input  l2_slots_t                      l2_announce_i,
    input  logic                           l2_walk_valid_i,
    input  l2_walk_resp_t                  l2_walk_resp_i,
    input  logic                           l2_wake_valid_i,
    input  l2_slot_t                       l2_wake_i,

    // Bump and taken invalidation in this cycle
    input logic   bump_valid_i,
    input logic   inval_taken_i,
    input inval_t inval_i,

    // Walk results held for the core
    output logic walk_held_o,

    // Entry array probes and writes
    output logic       [PROBES-1:0]             probe_load_o,
    output logic       [PROBES-1:0][ VPN_W-1:0] probe_vpn_o,
    output xlate_ctx_t [PROBES-1:0]             probe_ctx_o,
    output logic                                pending_valid_o,
    output tlb_entry_t                          pending_entry_o,
    output logic       [WRITES-1:0]             write_load_o,
    output logic       [WRITES-1:0]             write_valid_o,
    output tlb_entry_t [WRITES-1:0]             write_entry_o,
    output logic       [WRITES-1:0][PROBES-1:0] write_source_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic       [      1:0]             compare_mine;
  logic       [      1:0][SLOT_W-1:0] compare_slot;
  logic       [SLOTS-1:0]             walk_slots;
  logic                               walk_stale;
  logic       [SLOTS-1:0][ VPN_W-1:0] slot_vpn;
  xlate_ctx_t [SLOTS-1:0]             slot_ctx;

  // Miss slots
  pgo_l1_slots #(
      .SLOTS   (SLOTS),
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .IS_DTLB (IS_DTLB)
  ) u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_req_i         (alloc_req_i),
      .alloc_ctx_i         (alloc_ctx_i),
      .alloc_force_walk_i  (alloc_force_walk_i),
      .alloc_out_of_range_i(alloc_out_of_range_i),
      .port_free_next_o    (port_free_next_o),
      .port_due_next_o     (port_due_next_o),
      .answer_valid_o      (answer_valid_o),
      .answer_o            (answer_o),
      .answer_enclave_o    (answer_enclave_o),
      .answer_log_valid_o  (answer_log_valid_o),
      .answer_log_o        (answer_log_o),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_o            (l2_req_o),
      .l2_compare_valid_i  (l2_compare_valid_i),
      .l2_compare_i        (l2_compare_i),
      .l2_lookup_valid_i   (l2_lookup_valid_i),
      .l2_lookup_resp_i    (l2_lookup_resp_i),
      .l2_announce_valid_i (l2_announce_valid_i),
      .l2_announce_i       (l2_announce_i),
      .l2_walk_valid_i     (l2_walk_valid_i),
      .l2_walk_resp_i      (l2_walk_resp_i),
      .l2_wake_valid_i     (l2_wake_valid_i),
      .l2_wake_i           (l2_wake_i),
      .bump_valid_i        (bump_valid_i),
      .inval_taken_i       (inval_taken_i),
      .inval_i             (inval_i),
      .walk_held_o         (walk_held_o),
      .compare_mine_o      (compare_mine),
      .compare_slot_o      (compare_slot),
      .walk_slots_o        (walk_slots),
      .walk_stale_o        (walk_stale),
      .slot_vpn_o          (slot_vpn),
      .slot_ctx_o          (slot_ctx)
  );

  // Fill ports; an install is dropped on any bump or taken invalidation, and a walk result also
  // on an invalidation covering it in its announcement cycle
  logic stale;

  assign stale = bump_valid_i || inval_taken_i;

  pgo_l1_fill #(
      .SLOTS   (SLOTS),
      .CHANNELS(CHANNELS),
      .WRITES  (WRITES),
      .IS_DTLB (IS_DTLB)
  ) u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .l2_lookup_valid_i(l2_lookup_valid_i),
      .l2_lookup_resp_i (l2_lookup_resp_i),
      .l2_walk_valid_i  (l2_walk_valid_i && !walk_stale),
      .l2_walk_leaf_i   (l2_walk_resp_i.result.status == WALK_LEAF),
      .l2_walk_entry_i  (l2_walk_resp_i.result.entry),
      .compare_mine_i   (compare_mine),
      .compare_slot_i   (compare_slot),
      .walk_slots_i     (walk_slots),
      .slot_vpn_i       (slot_vpn),
      .slot_ctx_i       (slot_ctx),
      .stale_i          (stale),
      .probe_load_o     (probe_load_o),
      .probe_vpn_o      (probe_vpn_o),
      .probe_ctx_o      (probe_ctx_o),
      .pending_valid_o  (pending_valid_o),
      .pending_entry_o  (pending_entry_o),
      .write_load_o     (write_load_o),
      .write_valid_o    (write_valid_o),
      .write_entry_o    (write_entry_o),
      .write_source_o   (write_source_o)
  );

endmodule
