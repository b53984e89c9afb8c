// Poggio-MMU top level: one instance beside one core

module pgo_top
  import pgo_pkg::*;
#(
  parameter int unsigned RING_NODES = 4
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [NODE_W-1:0]     node_id_i,

  // Fetch translation
  input  logic                  core_fetch_valid_i,
  output logic                  core_fetch_ready_o,
  input  xlate_req_t            core_fetch_req_i,
  output logic                  core_fetch_resp_valid_o,
  output xlate_resp_t           core_fetch_resp_o,

  // Load translation
  input  logic                  core_load_valid_i,
  output logic                  core_load_ready_o,
  input  xlate_req_t            core_load_req_i,
  output logic                  core_load_resp_valid_o,
  output xlate_resp_t           core_load_resp_o,

  // Store translation
  input  logic                  core_store_valid_i,
  output logic                  core_store_ready_o,
  input  xlate_req_t            core_store_req_i,
  output logic                  core_store_resp_valid_o,
  output xlate_resp_t           core_store_resp_o,

  // Retire tokens: fetch, load, store
  input  logic [2:0]            core_retire_valid_i,
  input  epoch_tag_t [2:0]      core_retire_tag_i,

  // Fences
  input  logic                  core_fence_valid_i,
  output logic                  core_fence_ready_o,
  input  fence_req_t            core_fence_req_i,
  output logic                  core_fence_done_o,

  // Context CSRs
  input  logic                  core_csr_valid_i,
  input  csr_write_t            core_csr_write_i,
  output logic [ENCLAVE_W-1:0]  core_enclave_o,

  // Monitor
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0] apb_paddr_i,
  input  logic [APB_DATA_W-1:0] apb_pwdata_i,
  input  logic [3:0]            apb_pstrb_i,
  input  logic [2:0]            apb_pprot_i,
  output logic [APB_DATA_W-1:0] apb_prdata_o,
  output logic                  apb_pready_o,
  output logic                  apb_pslverr_o,

  // Memory
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,
  output logic [AXI_ID_W-1:0]   axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [7:0]            axi_awlen_o,
  output logic [2:0]            axi_awsize_o,
  output logic [1:0]            axi_awburst_o,
  output logic                  axi_awlock_o,
  output logic [3:0]            axi_awcache_o,
  output logic [2:0]            axi_awprot_o,
  output logic [3:0]            axi_awqos_o,
  output logic [AXI_USER_W-1:0] axi_awuser_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [7:0]            axi_wstrb_o,
  output logic                  axi_wlast_o,
  input  logic                  axi_bvalid_i,
  output logic                  axi_bready_o,
  input  logic [AXI_ID_W-1:0]   axi_bid_i,
  input  logic [1:0]            axi_bresp_i,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,
  output logic [AXI_ID_W-1:0]   axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [7:0]            axi_arlen_o,
  output logic [2:0]            axi_arsize_o,
  output logic [1:0]            axi_arburst_o,
  output logic                  axi_arlock_o,
  output logic [3:0]            axi_arcache_o,
  output logic [2:0]            axi_arprot_o,
  output logic [3:0]            axi_arqos_o,
  output logic [AXI_USER_W-1:0] axi_aruser_o,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,
  input  logic [AXI_ID_W-1:0]   axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [1:0]            axi_rresp_i,
  input  logic                  axi_rlast_i,

  // Shootdown ring
  input  ring_msg_t             ring_i,
  output ring_msg_t             ring_o,
  input  logic                  ring_quiesce_i,

  output logic                  irq_o
);

  // Context CSR copies
  csr_state_t regs_tlb_csr;

  // Ownership and log configuration
  own_config_t regs_own_config;
  logic        regs_own_flush;
  log_config_t regs_fault_config;
  log_status_t fault_regs_status;

  // Monitor commands
  logic                 regs_sdn_bump_valid;
  logic                 sdn_regs_bump_ready;
  logic [ENCLAVE_W-1:0] regs_sdn_bump_enclave;
  logic                 regs_sdn_shootdown_valid;
  shootdown_cmd_t       regs_sdn_shootdown;
  logic                 sdn_regs_shootdown_accept;
  sd_status_t           sdn_regs_status;
  logic [31:0]          regs_sdn_timeout;

  // Epochs
  logic                 sdn_epoch_bump_valid;
  logic [ENCLAVE_W-1:0] sdn_epoch_bump_enclave;
  logic                 epoch_sdn_bump_ready;
  logic [ENCLAVES-1:0]  epoch_sdn_prev_zero;
  logic [ENCLAVES-1:0]  epoch_parked;
  logic                 epoch_bump_valid;
  bump_t                epoch_bump;
  logic [2:0]           tlb_epoch_count_valid;
  epoch_tag_t [2:0]     tlb_epoch_count_tag;
  logic                 epoch_tlb_accept;
  logic [ENCLAVE_W-1:0] regs_epoch_enclave;
  epoch_readback_t      epoch_regs_readback;
  logic                 epoch_regs_underflow;

  // Bump wait
  logic                 epoch_hold;
  logic                 own_epoch_busy;
  logic                 own_epoch_resent;
  logic                 ptw_epoch_busy;
  logic                 l2_epoch_busy;
  logic [1:0]           tlb_epoch_busy;

  // Invalidations
  logic   sdn_inval_valid;
  inval_t sdn_inval;
  logic   l2_sdn_inval_ready;
  logic   l2_sdn_inval_busy;

  // L1 to L2: fetch, load side, store side
  logic [2:0]            tlb_l2_req_valid;
  logic [2:0]            l2_tlb_req_ready;
  l2_req_t [2:0]         tlb_l2_req;
  logic [1:0]            l2_tlb_compare_valid;
  l2_slot_t [1:0]        l2_tlb_compare;
  logic [1:0]            l2_tlb_lookup_valid;
  l2_lookup_resp_t [1:0] l2_tlb_lookup_resp;
  logic                  l2_tlb_announce_valid;
  l2_slots_t             l2_tlb_announce;
  logic                  l2_tlb_walk_valid;
  l2_walk_resp_t         l2_tlb_walk_resp;
  logic                  l2_tlb_wake_valid;
  l2_slot_t              l2_tlb_wake;

  // Violation log records: fetch, load, store
  logic [2:0]            tlb_fault_log_valid;
  log_record_t [2:0]     tlb_fault_log;

  // Walks
  logic       l2_ptw_walk_valid;
  logic       ptw_l2_walk_ready;
  walk_req_t  l2_ptw_walk_req;
  logic       ptw_l2_walk_valid;
  walk_resp_t ptw_l2_walk_resp;

  // Ownership checks
  logic      ptw_own_req_valid;
  logic      own_ptw_req_ready;
  own_req_t  ptw_own_req;
  logic      own_ptw_resp_valid;
  own_resp_t own_ptw_resp;

  // Memory reads and log writes
  logic       ptw_axi_read_valid;
  logic       axi_ptw_read_ready;
  read_req_t  ptw_axi_read;
  logic       axi_ptw_resp_valid;
  read_resp_t axi_ptw_resp;
  logic       own_axi_read_valid;
  logic       axi_own_read_ready;
  read_req_t  own_axi_read;
  logic       axi_own_resp_valid;
  read_resp_t axi_own_resp;
  logic       fault_axi_write_valid;
  logic       axi_fault_write_ready;
  log_write_t fault_axi_write;
  logic       axi_fault_write_done;
  logic       axi_fault_write_error;

  // Registers and context CSRs
  pgo_regs #(
    .RING_NODES(RING_NODES)
  ) u_regs (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .node_id_i                  (node_id_i),
    .core_csr_valid_i           (core_csr_valid_i),
    .core_csr_write_i           (core_csr_write_i),
    .core_enclave_o             (core_enclave_o),
    .regs_tlb_csr_o             (regs_tlb_csr),
    .apb_psel_i                 (apb_psel_i),
    .apb_penable_i              (apb_penable_i),
    .apb_pwrite_i               (apb_pwrite_i),
    .apb_paddr_i                (apb_paddr_i),
    .apb_pwdata_i               (apb_pwdata_i),
    .apb_pstrb_i                (apb_pstrb_i),
    .apb_pprot_i                (apb_pprot_i),
    .apb_prdata_o               (apb_prdata_o),
    .apb_pready_o               (apb_pready_o),
    .apb_pslverr_o              (apb_pslverr_o),
    .regs_own_config_o          (regs_own_config),
    .regs_own_flush_o           (regs_own_flush),
    .regs_sdn_bump_valid_o      (regs_sdn_bump_valid),
    .sdn_regs_bump_ready_i      (sdn_regs_bump_ready),
    .regs_sdn_bump_enclave_o    (regs_sdn_bump_enclave),
    .regs_sdn_shootdown_valid_o (regs_sdn_shootdown_valid),
    .regs_sdn_shootdown_o       (regs_sdn_shootdown),
    .sdn_regs_shootdown_accept_i(sdn_regs_shootdown_accept),
    .sdn_regs_status_i          (sdn_regs_status),
    .regs_sdn_timeout_o         (regs_sdn_timeout),
    .regs_epoch_enclave_o       (regs_epoch_enclave),
    .epoch_regs_readback_i      (epoch_regs_readback),
    .epoch_regs_underflow_i     (epoch_regs_underflow),
    .epoch_regs_parked_i        (epoch_parked),
    .regs_fault_config_o        (regs_fault_config),
    .fault_regs_status_i        (fault_regs_status),
    .irq_o                      (irq_o)
  );

  // Instruction TLB
  pgo_itlb u_itlb (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .core_fetch_valid_i        (core_fetch_valid_i),
    .core_fetch_ready_o        (core_fetch_ready_o),
    .core_fetch_req_i          (core_fetch_req_i),
    .core_fetch_resp_valid_o   (core_fetch_resp_valid_o),
    .core_fetch_resp_o         (core_fetch_resp_o),
    .regs_tlb_csr_i            (regs_tlb_csr),
    .epoch_tlb_accept_i        (epoch_tlb_accept),
    .epoch_bump_valid_i        (epoch_bump_valid),
    .epoch_bump_i              (epoch_bump),
    .sdn_inval_valid_i         (sdn_inval_valid),
    .sdn_inval_i               (sdn_inval),
    .l2_sdn_inval_ready_i      (l2_sdn_inval_ready),
    .itlb_l2_req_valid_o       (tlb_l2_req_valid[0]),
    .l2_itlb_req_ready_i       (l2_tlb_req_ready[0]),
    .itlb_l2_req_o             (tlb_l2_req[0]),
    .l2_tlb_compare_valid_i    (l2_tlb_compare_valid),
    .l2_tlb_compare_i          (l2_tlb_compare),
    .l2_tlb_lookup_valid_i     (l2_tlb_lookup_valid),
    .l2_tlb_lookup_resp_i      (l2_tlb_lookup_resp),
    .l2_tlb_announce_valid_i   (l2_tlb_announce_valid),
    .l2_tlb_announce_i         (l2_tlb_announce),
    .l2_tlb_walk_valid_i       (l2_tlb_walk_valid),
    .l2_tlb_walk_resp_i        (l2_tlb_walk_resp),
    .l2_tlb_wake_valid_i       (l2_tlb_wake_valid),
    .l2_tlb_wake_i             (l2_tlb_wake),
    .itlb_fault_log_valid_o    (tlb_fault_log_valid[0]),
    .itlb_fault_log_o          (tlb_fault_log[0]),
    .itlb_epoch_busy_o         (tlb_epoch_busy[0])
  );

  // Data TLB
  pgo_dtlb u_dtlb (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .core_load_valid_i           (core_load_valid_i),
    .core_load_ready_o           (core_load_ready_o),
    .core_load_req_i             (core_load_req_i),
    .core_load_resp_valid_o      (core_load_resp_valid_o),
    .core_load_resp_o            (core_load_resp_o),
    .core_store_valid_i          (core_store_valid_i),
    .core_store_ready_o          (core_store_ready_o),
    .core_store_req_i            (core_store_req_i),
    .core_store_resp_valid_o     (core_store_resp_valid_o),
    .core_store_resp_o           (core_store_resp_o),
    .regs_tlb_csr_i              (regs_tlb_csr),
    .epoch_tlb_accept_i          (epoch_tlb_accept),
    .epoch_bump_valid_i          (epoch_bump_valid),
    .epoch_bump_i                (epoch_bump),
    .sdn_inval_valid_i           (sdn_inval_valid),
    .sdn_inval_i                 (sdn_inval),
    .l2_sdn_inval_ready_i        (l2_sdn_inval_ready),
    .dtlb_l2_req_valid_o         (tlb_l2_req_valid[2:1]),
    .l2_dtlb_req_ready_i         (l2_tlb_req_ready[2:1]),
    .dtlb_l2_req_o               (tlb_l2_req[2:1]),
    .l2_tlb_compare_valid_i      (l2_tlb_compare_valid),
    .l2_tlb_compare_i            (l2_tlb_compare),
    .l2_tlb_lookup_valid_i       (l2_tlb_lookup_valid),
    .l2_tlb_lookup_resp_i        (l2_tlb_lookup_resp),
    .l2_tlb_announce_valid_i     (l2_tlb_announce_valid),
    .l2_tlb_announce_i           (l2_tlb_announce),
    .l2_tlb_walk_valid_i         (l2_tlb_walk_valid),
    .l2_tlb_walk_resp_i          (l2_tlb_walk_resp),
    .l2_tlb_wake_valid_i         (l2_tlb_wake_valid),
    .l2_tlb_wake_i               (l2_tlb_wake),
    .dtlb_fault_log_valid_o      (tlb_fault_log_valid[2:1]),
    .dtlb_fault_log_o            (tlb_fault_log[2:1]),
    .dtlb_epoch_busy_o           (tlb_epoch_busy[1])
  );

  // Second-level TLB and miss queue
  pgo_l2tlb u_l2tlb (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .tlb_l2_req_valid_i   (tlb_l2_req_valid),
    .l2_tlb_req_ready_o   (l2_tlb_req_ready),
    .tlb_l2_req_i         (tlb_l2_req),
    .l2_tlb_compare_valid_o (l2_tlb_compare_valid),
    .l2_tlb_compare_o       (l2_tlb_compare),
    .l2_tlb_lookup_valid_o  (l2_tlb_lookup_valid),
    .l2_tlb_lookup_resp_o   (l2_tlb_lookup_resp),
    .l2_tlb_announce_valid_o(l2_tlb_announce_valid),
    .l2_tlb_announce_o      (l2_tlb_announce),
    .l2_tlb_walk_valid_o    (l2_tlb_walk_valid),
    .l2_tlb_walk_resp_o     (l2_tlb_walk_resp),
    .l2_tlb_wake_valid_o    (l2_tlb_wake_valid),
    .l2_tlb_wake_o          (l2_tlb_wake),
    .l2_ptw_walk_valid_o  (l2_ptw_walk_valid),
    .ptw_l2_walk_ready_i  (ptw_l2_walk_ready),
    .l2_ptw_walk_req_o    (l2_ptw_walk_req),
    .ptw_l2_walk_valid_i  (ptw_l2_walk_valid),
    .ptw_l2_walk_resp_i   (ptw_l2_walk_resp),
    .epoch_bump_valid_i   (epoch_bump_valid),
    .epoch_bump_i         (epoch_bump),
    .sdn_inval_valid_i    (sdn_inval_valid),
    .sdn_inval_i          (sdn_inval),
    .l2_sdn_inval_ready_o (l2_sdn_inval_ready),
    .l2_sdn_inval_busy_o  (l2_sdn_inval_busy),
    .l2_epoch_busy_o      (l2_epoch_busy)
  );

  // Nested walkers with their walk caches
  pgo_ptw u_ptw (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .l2_ptw_walk_valid_i (l2_ptw_walk_valid),
    .ptw_l2_walk_ready_o (ptw_l2_walk_ready),
    .l2_ptw_walk_req_i   (l2_ptw_walk_req),
    .ptw_l2_walk_valid_o (ptw_l2_walk_valid),
    .ptw_l2_walk_resp_o  (ptw_l2_walk_resp),
    .ptw_own_req_valid_o (ptw_own_req_valid),
    .own_ptw_req_ready_i (own_ptw_req_ready),
    .ptw_own_req_o       (ptw_own_req),
    .own_ptw_resp_valid_i(own_ptw_resp_valid),
    .own_ptw_resp_i      (own_ptw_resp),
    .ptw_axi_read_valid_o(ptw_axi_read_valid),
    .axi_ptw_read_ready_i(axi_ptw_read_ready),
    .ptw_axi_read_o      (ptw_axi_read),
    .axi_ptw_resp_valid_i(axi_ptw_resp_valid),
    .axi_ptw_resp_i      (axi_ptw_resp),
    .epoch_bump_valid_i  (epoch_bump_valid),
    .epoch_bump_i        (epoch_bump),
    .sdn_inval_valid_i   (sdn_inval_valid),
    .sdn_inval_i         (sdn_inval),
    .l2_sdn_inval_ready_i(l2_sdn_inval_ready),
    .epoch_hold_i        (epoch_hold),
    .ptw_epoch_busy_o    (ptw_epoch_busy)
  );

  // Ownership checker
  pgo_own u_own (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ptw_own_req_valid_i (ptw_own_req_valid),
    .own_ptw_req_ready_o (own_ptw_req_ready),
    .ptw_own_req_i       (ptw_own_req),
    .own_ptw_resp_valid_o(own_ptw_resp_valid),
    .own_ptw_resp_o      (own_ptw_resp),
    .own_axi_read_valid_o(own_axi_read_valid),
    .axi_own_read_ready_i(axi_own_read_ready),
    .own_axi_read_o      (own_axi_read),
    .axi_own_resp_valid_i(axi_own_resp_valid),
    .axi_own_resp_i      (axi_own_resp),
    .regs_own_config_i   (regs_own_config),
    .regs_own_flush_i    (regs_own_flush),
    .epoch_bump_valid_i  (epoch_bump_valid),
    .epoch_bump_i        (epoch_bump),
    .epoch_hold_i        (epoch_hold),
    .own_epoch_busy_o    (own_epoch_busy),
    .own_epoch_resent_o  (own_epoch_resent)
  );

  // Responses to count, as the core sees them
  assign tlb_epoch_count_valid = {core_store_resp_valid_o, core_load_resp_valid_o,
                                  core_fetch_resp_valid_o};
  assign tlb_epoch_count_tag = {core_store_resp_o.epoch_tag, core_load_resp_o.epoch_tag,
                                core_fetch_resp_o.epoch_tag};

  // Epochs and outstanding counters
  pgo_epoch u_epoch (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .sdn_epoch_bump_valid_i     (sdn_epoch_bump_valid),
    .sdn_epoch_bump_enclave_i   (sdn_epoch_bump_enclave),
    .epoch_sdn_bump_ready_o     (epoch_sdn_bump_ready),
    .epoch_sdn_prev_zero_o      (epoch_sdn_prev_zero),
    .epoch_parked_o             (epoch_parked),
    .epoch_bump_valid_o         (epoch_bump_valid),
    .epoch_bump_o               (epoch_bump),
    .tlb_epoch_count_valid_i    (tlb_epoch_count_valid),
    .tlb_epoch_count_tag_i      (tlb_epoch_count_tag),
    .epoch_tlb_accept_o         (epoch_tlb_accept),
    .core_retire_valid_i        (core_retire_valid_i),
    .core_retire_tag_i          (core_retire_tag_i),
    .regs_epoch_enclave_i       (regs_epoch_enclave),
    .epoch_regs_readback_o      (epoch_regs_readback),
    .epoch_regs_underflow_o     (epoch_regs_underflow),
    .own_epoch_busy_i           (own_epoch_busy),
    .own_epoch_resent_i         (own_epoch_resent),
    .ptw_epoch_busy_i           (ptw_epoch_busy),
    .l2_epoch_busy_i            (l2_epoch_busy),
    .tlb_epoch_busy_i           (tlb_epoch_busy),
    .epoch_hold_o               (epoch_hold)
  );

  // Ring node and fence sequencer
  pgo_sdn #(
    .RING_NODES(RING_NODES)
  ) u_sdn (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .node_id_i                  (node_id_i),
    .ring_i                     (ring_i),
    .ring_o                     (ring_o),
    .ring_quiesce_i             (ring_quiesce_i),
    .regs_sdn_bump_valid_i      (regs_sdn_bump_valid),
    .sdn_regs_bump_ready_o      (sdn_regs_bump_ready),
    .regs_sdn_bump_enclave_i    (regs_sdn_bump_enclave),
    .regs_sdn_shootdown_valid_i (regs_sdn_shootdown_valid),
    .regs_sdn_shootdown_i       (regs_sdn_shootdown),
    .sdn_regs_shootdown_accept_o(sdn_regs_shootdown_accept),
    .sdn_regs_status_o          (sdn_regs_status),
    .regs_sdn_timeout_i         (regs_sdn_timeout),
    .sdn_epoch_bump_valid_o     (sdn_epoch_bump_valid),
    .sdn_epoch_bump_enclave_o   (sdn_epoch_bump_enclave),
    .epoch_sdn_bump_ready_i     (epoch_sdn_bump_ready),
    .epoch_bump_valid_i         (epoch_bump_valid),
    .epoch_bump_i               (epoch_bump),
    .epoch_sdn_prev_zero_i      (epoch_sdn_prev_zero),
    .epoch_sdn_parked_i         (epoch_parked),
    .core_fence_valid_i         (core_fence_valid_i),
    .core_fence_ready_o         (core_fence_ready_o),
    .core_fence_req_i           (core_fence_req_i),
    .core_fence_done_o          (core_fence_done_o),
    .sdn_inval_valid_o          (sdn_inval_valid),
    .sdn_inval_o                (sdn_inval),
    .l2_sdn_inval_ready_i       (l2_sdn_inval_ready),
    .l2_sdn_inval_busy_i        (l2_sdn_inval_busy)
  );

  // Memory manager
  pgo_axi u_axi (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ptw_axi_read_valid_i   (ptw_axi_read_valid),
    .axi_ptw_read_ready_o   (axi_ptw_read_ready),
    .ptw_axi_read_i         (ptw_axi_read),
    .axi_ptw_resp_valid_o   (axi_ptw_resp_valid),
    .axi_ptw_resp_o         (axi_ptw_resp),
    .own_axi_read_valid_i   (own_axi_read_valid),
    .axi_own_read_ready_o   (axi_own_read_ready),
    .own_axi_read_i         (own_axi_read),
    .axi_own_resp_valid_o   (axi_own_resp_valid),
    .axi_own_resp_o         (axi_own_resp),
    .fault_axi_write_valid_i(fault_axi_write_valid),
    .axi_fault_write_ready_o(axi_fault_write_ready),
    .fault_axi_write_i      (fault_axi_write),
    .axi_fault_write_done_o (axi_fault_write_done),
    .axi_fault_write_error_o(axi_fault_write_error),
    .axi_awvalid_o          (axi_awvalid_o),
    .axi_awready_i          (axi_awready_i),
    .axi_awid_o             (axi_awid_o),
    .axi_awaddr_o           (axi_awaddr_o),
    .axi_awlen_o            (axi_awlen_o),
    .axi_awsize_o           (axi_awsize_o),
    .axi_awburst_o          (axi_awburst_o),
    .axi_awlock_o           (axi_awlock_o),
    .axi_awcache_o          (axi_awcache_o),
    .axi_awprot_o           (axi_awprot_o),
    .axi_awqos_o            (axi_awqos_o),
    .axi_awuser_o           (axi_awuser_o),
    .axi_wvalid_o           (axi_wvalid_o),
    .axi_wready_i           (axi_wready_i),
    .axi_wdata_o            (axi_wdata_o),
    .axi_wstrb_o            (axi_wstrb_o),
    .axi_wlast_o            (axi_wlast_o),
    .axi_bvalid_i           (axi_bvalid_i),
    .axi_bready_o           (axi_bready_o),
    .axi_bid_i              (axi_bid_i),
    .axi_bresp_i            (axi_bresp_i),
    .axi_arvalid_o          (axi_arvalid_o),
    .axi_arready_i          (axi_arready_i),
    .axi_arid_o             (axi_arid_o),
    .axi_araddr_o           (axi_araddr_o),
    .axi_arlen_o            (axi_arlen_o),
    .axi_arsize_o           (axi_arsize_o),
    .axi_arburst_o          (axi_arburst_o),
    .axi_arlock_o           (axi_arlock_o),
    .axi_arcache_o          (axi_arcache_o),
    .axi_arprot_o           (axi_arprot_o),
    .axi_arqos_o            (axi_arqos_o),
    .axi_aruser_o           (axi_aruser_o),
    .axi_rvalid_i           (axi_rvalid_i),
    .axi_rready_o           (axi_rready_o),
    .axi_rid_i              (axi_rid_i),
    .axi_rdata_i            (axi_rdata_i),
    .axi_rresp_i            (axi_rresp_i),
    .axi_rlast_i            (axi_rlast_i)
  );

  // Fault log ring
  pgo_fault u_fault (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .node_id_i              (node_id_i),
    .tlb_fault_log_valid_i  (tlb_fault_log_valid),
    .tlb_fault_log_i        (tlb_fault_log),
    .regs_fault_config_i    (regs_fault_config),
    .fault_regs_status_o    (fault_regs_status),
    .fault_axi_write_valid_o(fault_axi_write_valid),
    .axi_fault_write_ready_i(axi_fault_write_ready),
    .fault_axi_write_o      (fault_axi_write),
    .axi_fault_write_done_i (axi_fault_write_done),
    .axi_fault_write_error_i(axi_fault_write_error)
  );

endmodule
