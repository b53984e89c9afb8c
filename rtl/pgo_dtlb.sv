// Data TLB: 48 entries with a load and a store lookup per cycle, eight shared miss slots

module pgo_dtlb
  import pgo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load translation
    input  logic        core_load_valid_i,
    output logic        core_load_ready_o,
    input  xlate_req_t  core_load_req_i,
    output logic        core_load_resp_valid_o,
    output xlate_resp_t core_load_resp_o,

    // Store translation
    input  logic        core_store_valid_i,
    output logic        core_store_ready_o,
    input  xlate_req_t  core_store_req_i,
    output logic        core_store_resp_valid_o,
    output xlate_resp_t core_store_resp_o,

    input csr_state_t regs_tlb_csr_i,

    // Outstanding limit
    input logic epoch_tlb_accept_i,

    // Clears
    input logic   epoch_bump_valid_i,
    input bump_t  epoch_bump_i,
    input logic   sdn_inval_valid_i,
    input inval_t sdn_inval_i,
    input logic   l2_sdn_inval_ready_i,

    // Second level: load side, store side
    output logic            [1:0] dtlb_l2_req_valid_o,
    input  logic            [1:0] l2_dtlb_req_ready_i,
    output l2_req_t         [1:0] dtlb_l2_req_o,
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

    // Violation log: load, store
    output logic        [1:0] dtlb_fault_log_valid_o,
    output log_record_t [1:0] dtlb_fault_log_o,

    // Walk results in the miss slots not yet answered
    output logic dtlb_epoch_busy_o
);

  logic        [1:0] core_valid;
  logic        [1:0] core_ready;
  xlate_req_t  [1:0] core_req;
  logic        [1:0] core_resp_valid;
  xlate_resp_t [1:0] core_resp;

  assign core_valid              = {core_store_valid_i, core_load_valid_i};
  assign core_req                = {core_store_req_i, core_load_req_i};

  assign core_load_ready_o       = core_ready[0];
  assign core_store_ready_o      = core_ready[1];
  assign core_load_resp_valid_o  = core_resp_valid[0];
  assign core_store_resp_valid_o = core_resp_valid[1];
  assign core_load_resp_o        = core_resp[0];
  assign core_store_resp_o       = core_resp[1];

  pgo_l1_tlb #(
      .ENTRIES (DTLB_ENTRIES),
      .SLOTS   (DTLB_SLOTS),
      .PORTS   (2),
      .CHANNELS(2),
      .WRITES  (2),
      .IS_DTLB (1'b1)
  ) u_tlb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .core_tlb_valid_i       (core_valid),
      .tlb_core_ready_o       (core_ready),
      .core_tlb_req_i         (core_req),
      .tlb_core_resp_valid_o  (core_resp_valid),
      .tlb_core_resp_o        (core_resp),
      .regs_tlb_csr_i         (regs_tlb_csr_i),
      .epoch_tlb_accept_i     (epoch_tlb_accept_i),
      .epoch_bump_valid_i     (epoch_bump_valid_i),
      .epoch_bump_i           (epoch_bump_i),
      .sdn_inval_valid_i      (sdn_inval_valid_i),
      .sdn_inval_i            (sdn_inval_i),
      .l2_sdn_inval_ready_i   (l2_sdn_inval_ready_i),
      .tlb_l2_req_valid_o     (dtlb_l2_req_valid_o),
      .l2_tlb_req_ready_i     (l2_dtlb_req_ready_i),
      .tlb_l2_req_o           (dtlb_l2_req_o),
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
      .tlb_fault_log_valid_o  (dtlb_fault_log_valid_o),
      .tlb_fault_log_o        (dtlb_fault_log_o),
      .tlb_epoch_busy_o       (dtlb_epoch_busy_o)
  );

endmodule
