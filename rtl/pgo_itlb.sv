// Instruction TLB: 32 entries of every page size, four miss slots

module pgo_itlb
  import pgo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fetch translation
    input  logic        core_fetch_valid_i,
    output logic        core_fetch_ready_o,
    input  xlate_req_t  core_fetch_req_i,
    output logic        core_fetch_resp_valid_o,
    output xlate_resp_t core_fetch_resp_o,

    input csr_state_t regs_tlb_csr_i,

    // Outstanding limit
    input logic epoch_tlb_accept_i,

    // Clears
    input logic   epoch_bump_valid_i,
    input bump_t  epoch_bump_i,
    input logic   sdn_inval_valid_i,
    input inval_t sdn_inval_i,
    input logic   l2_sdn_inval_ready_i,

    // Second level
    output logic                  itlb_l2_req_valid_o,
    input  logic                  l2_itlb_req_ready_i,
    output l2_req_t               itlb_l2_req_o,
    input  logic            [1:0] l2_tlb_compare_valid_i,
    input  l2_slot_t        [1:0] l2_tlb_compare_i,
    input  logic            [1:0] l2_tlb_lookup_valid_i,
    input  l2_lookup_resp_t [1:0] l2_tlb_lookup_resp_i,
    input  logic                  l2_tlb_announce_valid_i,
    input  l2_slots_t             l2_tlb_announce_i,
    input  logic                  l2_tlb_walk_valid_i,
    input  l2_walk_resp_t         l2_tlb_walk_resp_i,
    input  logic                  l2_tlb_wake_valid_i,
    input  l2_slot_t              l2_tlb_wake_i,

    // Violation log
    output logic        itlb_fault_log_valid_o,
    output log_record_t itlb_fault_log_o,

    // Walk results in the miss slots not yet answered
    output logic itlb_epoch_busy_o
);

  pgo_l1_tlb #(
      .ENTRIES (ITLB_ENTRIES),
      .SLOTS   (ITLB_SLOTS),
      .PORTS   (1),
      .CHANNELS(1),
      .WRITES  (1),
      .IS_DTLB (1'b0)
  ) u_tlb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .core_tlb_valid_i       (core_fetch_valid_i),
      .tlb_core_ready_o       (core_fetch_ready_o),
      .core_tlb_req_i         (core_fetch_req_i),
      .tlb_core_resp_valid_o  (core_fetch_resp_valid_o),
      .tlb_core_resp_o        (core_fetch_resp_o),
      .regs_tlb_csr_i         (regs_tlb_csr_i),
      .epoch_tlb_accept_i     (epoch_tlb_accept_i),
      .epoch_bump_valid_i     (epoch_bump_valid_i),
      .epoch_bump_i           (epoch_bump_i),
      .sdn_inval_valid_i      (sdn_inval_valid_i),
      .sdn_inval_i            (sdn_inval_i),
      .l2_sdn_inval_ready_i   (l2_sdn_inval_ready_i),
      .tlb_l2_req_valid_o     (itlb_l2_req_valid_o),
      .l2_tlb_req_ready_i     (l2_itlb_req_ready_i),
      .tlb_l2_req_o           (itlb_l2_req_o),
      .l2_tlb_compare_valid_i (l2_tlb_compare_valid_i),
      .l2_tlb_compare_i       (l2_tlb_compare_i),
      .l2_tlb_lookup_valid_i  (l2_tlb_lookup_valid_i),
      .l2_tlb_lookup_resp_i   (l2_tlb_lookup_resp_i),
      .l2_tlb_announce_valid_i(l2_tlb_announce_valid_i),
      .l2_tlb_announce_i      (l2_tlb_announce_i),
      .l2_tlb_walk_valid_i    (l2_tlb_walk_valid_i),
      .l2_tlb_walk_resp_i     (l2_tlb_walk_resp_i),
      .l2_tlb_wake_valid_i    (l2_tlb_wake_valid_i),
      .l2_tlb_wake_i          (l2_tlb_wake_i),
      .tlb_fault_log_valid_o  (itlb_fault_log_valid_o),
      .tlb_fault_log_o        (itlb_fault_log_o),
      .tlb_epoch_busy_o       (itlb_epoch_busy_o)
  );

endmodule
