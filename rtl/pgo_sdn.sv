// Shootdown ring node and fence sequencer. The ring unit forwards and consumes ring messages
// and runs the shootdown started here, the bump unit turns every local part of a shootdown and
// every EPOCH_BUMP into bumps on the single port to the epoch unit and waits for the enclave
// to drain, and the fence unit carries out the core's fences in order.

module pgo_sdn
  import pgo_pkg::*;
#(
    parameter int unsigned RING_NODES = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic           [   NODE_W-1:0] node_id_i,
    // Ring
    input  ring_msg_t                      ring_i,
    output ring_msg_t                      ring_o,
    input  logic                           ring_quiesce_i,
    // Monitor
    input  logic                           regs_sdn_bump_valid_i,
    output logic                           sdn_regs_bump_ready_o,
    input  logic           [ENCLAVE_W-1:0] regs_sdn_bump_enclave_i,
    input  logic                           regs_sdn_shootdown_valid_i,
    input  shootdown_cmd_t                 regs_sdn_shootdown_i,
    output logic                           sdn_regs_shootdown_accept_o,
    output sd_status_t                     sdn_regs_status_o,
    input  logic           [         31:0] regs_sdn_timeout_i,
    // Epoch unit
    output logic                           sdn_epoch_bump_valid_o,
    output logic           [ENCLAVE_W-1:0] sdn_epoch_bump_enclave_o,
    input  logic                           epoch_sdn_bump_ready_i,
    input  logic                           epoch_bump_valid_i,
    input  bump_t                          epoch_bump_i,
    input  logic           [ ENCLAVES-1:0] epoch_sdn_prev_zero_i,
    input  logic           [ ENCLAVES-1:0] epoch_sdn_parked_i,
    // Fences
    input  logic                           core_fence_valid_i,
    output logic                           core_fence_ready_o,
    input  fence_req_t                     core_fence_req_i,
    output logic                           core_fence_done_o,
    output logic                           sdn_inval_valid_o,
    output inval_t                         sdn_inval_o,
    input  logic                           l2_sdn_inval_ready_i,
    input  logic                           l2_sdn_inval_busy_i
);

  localparam int unsigned PARTS = RING_NODES + 1;

  logic [PARTS-1:0]                ring_part_start;
  logic [PARTS-1:0]                ring_part_cancel;
  logic [PARTS-1:0][ENCLAVE_W-1:0] ring_part_enclave;
  logic [PARTS-1:0]                part_ring_done;

  // Ring node
  pgo_sdn_ring #(
      .RING_NODES(RING_NODES)
  ) u_ring (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .node_id_i                  (node_id_i),
      .ring_i                     (ring_i),
      .ring_o                     (ring_o),
      .ring_quiesce_i             (ring_quiesce_i),
      .regs_sdn_shootdown_valid_i (regs_sdn_shootdown_valid_i),
      .regs_sdn_shootdown_i       (regs_sdn_shootdown_i),
      .sdn_regs_shootdown_accept_o(sdn_regs_shootdown_accept_o),
      .sdn_regs_status_o          (sdn_regs_status_o),
      .regs_sdn_timeout_i         (regs_sdn_timeout_i),
      .ring_part_start_o          (ring_part_start),
      .ring_part_cancel_o         (ring_part_cancel),
      .ring_part_enclave_o        (ring_part_enclave),
      .part_ring_done_i           (part_ring_done)
  );

  // Bumps and drain waits
  pgo_sdn_bump #(
      .PARTS(PARTS)
  ) u_bump (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ring_part_start_i       (ring_part_start),
      .ring_part_cancel_i      (ring_part_cancel),
      .ring_part_enclave_i     (ring_part_enclave),
      .part_ring_done_o        (part_ring_done),
      .regs_sdn_bump_valid_i   (regs_sdn_bump_valid_i),
      .regs_sdn_bump_enclave_i (regs_sdn_bump_enclave_i),
      .sdn_regs_bump_ready_o   (sdn_regs_bump_ready_o),
      .sdn_epoch_bump_valid_o  (sdn_epoch_bump_valid_o),
      .sdn_epoch_bump_enclave_o(sdn_epoch_bump_enclave_o),
      .epoch_sdn_bump_ready_i  (epoch_sdn_bump_ready_i),
      .epoch_bump_valid_i      (epoch_bump_valid_i),
      .epoch_bump_i            (epoch_bump_i),
      .epoch_sdn_prev_zero_i   (epoch_sdn_prev_zero_i),
      .epoch_sdn_parked_i      (epoch_sdn_parked_i)
  );

  // Fences
  pgo_sdn_fence u_fence (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_fence_valid_i  (core_fence_valid_i),
      .core_fence_ready_o  (core_fence_ready_o),
      .core_fence_req_i    (core_fence_req_i),
      .core_fence_done_o   (core_fence_done_o),
      .sdn_inval_valid_o   (sdn_inval_valid_o),
      .sdn_inval_o         (sdn_inval_o),
      .l2_sdn_inval_ready_i(l2_sdn_inval_ready_i),
      .l2_sdn_inval_busy_i (l2_sdn_inval_busy_i)
  );

endmodule
