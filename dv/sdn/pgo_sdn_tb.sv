// Four ring nodes, each with its own epoch unit, joined in a ring with flat ports for cocotb

module pgo_sdn_tb
  import pgo_pkg::*;
#(
    parameter  int unsigned NODES      = 4,
    localparam int unsigned CHANNELS   = 3,
    localparam int unsigned TAG_W      = $bits(epoch_tag_t),
    localparam int unsigned FENCE_W    = $bits(fence_req_t),
    localparam int unsigned INVAL_W    = $bits(inval_t),
    localparam int unsigned RING_W     = $bits(ring_msg_t),
    localparam int unsigned STATUS_W   = $bits(sd_status_t),
    localparam int unsigned READBACK_W = $bits(epoch_readback_t),
    localparam int unsigned BUSY_W     = 5
) (
    input  logic                                clk_i,
    input  logic [                   NODES-1:0] rst_ni,
    input  logic [                   NODES-1:0] ring_quiesce_i,
    // Monitor
    input  logic [                   NODES-1:0] bump_valid_i,
    input  logic [         NODES*ENCLAVE_W-1:0] bump_enclave_i,
    output logic [                   NODES-1:0] bump_ready_o,
    input  logic [                   NODES-1:0] shootdown_valid_i,
    input  logic [         NODES*ENCLAVE_W-1:0] shootdown_enclave_i,
    input  logic [                   NODES-1:0] shootdown_all_i,
    output logic [                   NODES-1:0] shootdown_accept_o,
    output logic [          NODES*STATUS_W-1:0] status_o,
    input  logic [                NODES*32-1:0] timeout_i,
    input  logic [         NODES*ENCLAVE_W-1:0] readback_enclave_i,
    output logic [        NODES*READBACK_W-1:0] readback_o,
    output logic [                   NODES-1:0] parked_o,
    output logic [                   NODES-1:0] underflow_o,
    // Core side of the epoch unit
    input  logic [          NODES*CHANNELS-1:0] capture_valid_i,
    input  logic [NODES*CHANNELS*ENCLAVE_W-1:0] capture_enclave_i,
    output logic [  NODES*CHANNELS*EPOCH_W-1:0] capture_epoch_o,
    input  logic [          NODES*CHANNELS-1:0] retire_valid_i,
    input  logic [    NODES*CHANNELS*TAG_W-1:0] retire_tag_i,
    // Bump wait: busy of the ownership checker, walkers, L2, fetch and data TLBs per node
    input  logic [            NODES*BUSY_W-1:0] epoch_busy_i,
    output logic [                   NODES-1:0] own_hold_o,
    // Fences and the arrays
    input  logic [                   NODES-1:0] fence_valid_i,
    input  logic [           NODES*FENCE_W-1:0] fence_req_i,
    output logic [                   NODES-1:0] fence_ready_o,
    output logic [                   NODES-1:0] fence_done_o,
    output logic [                   NODES-1:0] inval_valid_o,
    output logic [           NODES*INVAL_W-1:0] inval_o,
    input  logic [                   NODES-1:0] inval_ready_i,
    input  logic [                   NODES-1:0] inval_busy_i,
    // Observed
    output logic [            NODES*RING_W-1:0] ring_o,
    output logic [                   NODES-1:0] epoch_bump_valid_o,
    output logic [         NODES*ENCLAVE_W-1:0] epoch_bump_enclave_o,
    output logic [                   NODES-1:0] sdn_bump_valid_o,
    output logic [         NODES*ENCLAVE_W-1:0] sdn_bump_enclave_o,
    output logic [                   NODES-1:0] sdn_bump_ready_o
);

  ring_msg_t [NODES-1:0] ring;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic                                           sdn_epoch_bump_valid;
    logic            [ENCLAVE_W-1:0]                sdn_epoch_bump_enclave;
    logic                                           epoch_sdn_bump_ready;
    logic            [ ENCLAVES-1:0]                epoch_sdn_prev_zero;
    logic            [ ENCLAVES-1:0]                epoch_parked;
    logic            [ENCLAVE_W-1:0]                readback_enclave;
    logic                                           epoch_bump_valid;
    bump_t                                          epoch_bump;
    logic                                           epoch_tlb_accept;
    epoch_tag_t      [ CHANNELS-1:0]                retire_tag;
    logic            [ CHANNELS-1:0][ENCLAVE_W-1:0] capture_enclave;
    logic            [ CHANNELS-1:0][  EPOCH_W-1:0] capture_epoch;
    epoch_tag_t      [ CHANNELS-1:0]                count_tag;
    epoch_readback_t                                readback;
    sd_status_t                                     status;
    shootdown_cmd_t                                 shootdown;
    fence_req_t                                     fence_req;
    inval_t                                         inval;

    assign readback_enclave    = readback_enclave_i[n*ENCLAVE_W+:ENCLAVE_W];
    assign shootdown.enclave   = shootdown_enclave_i[n*ENCLAVE_W+:ENCLAVE_W];
    assign shootdown.scope_all = shootdown_all_i[n];
    assign fence_req           = fence_req_t'(fence_req_i[n*FENCE_W+:FENCE_W]);

    for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
      localparam int unsigned INDEX = n * CHANNELS + c;
      assign retire_tag[c] = epoch_tag_t'(retire_tag_i[INDEX*TAG_W+:TAG_W]);
      assign capture_enclave[c] = capture_enclave_i[INDEX*ENCLAVE_W+:ENCLAVE_W];
      assign capture_epoch_o[INDEX*EPOCH_W+:EPOCH_W] = capture_epoch[c];
    end

    // A capture here is a response as the core sees it. A TLB loaded it in the cycle before,
    // tagged from its copy of the epochs as they stood then, and the epoch unit counts it now.
    logic [ ENCLAVES-1:0][EPOCH_W-1:0] epoch_copy_q;
    logic                              bumped_valid_q;
    logic [ENCLAVE_W-1:0]              bumped_enclave_q;

    always_ff @(posedge clk_i or negedge rst_ni[n]) begin
      if (!rst_ni[n]) begin
        epoch_copy_q     <= '0;
        bumped_valid_q   <= 1'b0;
        bumped_enclave_q <= '0;
      end else begin
        bumped_valid_q   <= epoch_bump_valid;
        bumped_enclave_q <= epoch_bump.enclave;
        if (epoch_bump_valid) begin
          epoch_copy_q[epoch_bump.enclave] <= epoch_copy_q[epoch_bump.enclave] + EPOCH_W'(1);
        end
      end
    end

    always_comb begin
      for (int c = 0; c < CHANNELS; c++) begin
        capture_epoch[c] = epoch_copy_q[capture_enclave[c]];
        if (bumped_valid_q && (capture_enclave[c] == bumped_enclave_q)) begin
          capture_epoch[c] = capture_epoch[c] - EPOCH_W'(1);
        end
        count_tag[c].enclave = capture_enclave[c];
        count_tag[c].epoch   = capture_epoch[c];
      end
    end

    pgo_epoch u_epoch (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni[n]),
        .sdn_epoch_bump_valid_i  (sdn_epoch_bump_valid),
        .sdn_epoch_bump_enclave_i(sdn_epoch_bump_enclave),
        .epoch_sdn_bump_ready_o  (epoch_sdn_bump_ready),
        .epoch_sdn_prev_zero_o   (epoch_sdn_prev_zero),
        .epoch_parked_o          (epoch_parked),
        .epoch_bump_valid_o      (epoch_bump_valid),
        .epoch_bump_o            (epoch_bump),
        .tlb_epoch_count_valid_i (capture_valid_i[n*CHANNELS+:CHANNELS]),
        .tlb_epoch_count_tag_i   (count_tag),
        .epoch_tlb_accept_o      (epoch_tlb_accept),
        .core_retire_valid_i     (retire_valid_i[n*CHANNELS+:CHANNELS]),
        .core_retire_tag_i       (retire_tag),
        .regs_epoch_enclave_i    (readback_enclave),
        .epoch_regs_readback_o   (readback),
        .epoch_regs_underflow_o  (underflow_o[n]),
        .own_epoch_busy_i        (epoch_busy_i[n*BUSY_W]),
        .own_epoch_resent_i      (1'b0),
        .ptw_epoch_busy_i        (epoch_busy_i[n*BUSY_W+1]),
        .l2_epoch_busy_i         (epoch_busy_i[n*BUSY_W+2]),
        .tlb_epoch_busy_i        (epoch_busy_i[n*BUSY_W+3+:2]),
        .epoch_hold_o            (own_hold_o[n])
    );

    pgo_sdn #(
        .RING_NODES(NODES)
    ) u_sdn (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni[n]),
        .node_id_i                  (NODE_W'(n)),
        .ring_i                     (ring[(n+NODES-1)%NODES]),
        .ring_o                     (ring[n]),
        .ring_quiesce_i             (ring_quiesce_i[n]),
        .regs_sdn_bump_valid_i      (bump_valid_i[n]),
        .sdn_regs_bump_ready_o      (bump_ready_o[n]),
        .regs_sdn_bump_enclave_i    (bump_enclave_i[n*ENCLAVE_W+:ENCLAVE_W]),
        .regs_sdn_shootdown_valid_i (shootdown_valid_i[n]),
        .regs_sdn_shootdown_i       (shootdown),
        .sdn_regs_shootdown_accept_o(shootdown_accept_o[n]),
        .sdn_regs_status_o          (status),
        .regs_sdn_timeout_i         (timeout_i[n*32+:32]),
        .sdn_epoch_bump_valid_o     (sdn_epoch_bump_valid),
        .sdn_epoch_bump_enclave_o   (sdn_epoch_bump_enclave),
        .epoch_sdn_bump_ready_i     (epoch_sdn_bump_ready),
        .epoch_bump_valid_i         (epoch_bump_valid),
        .epoch_bump_i               (epoch_bump),
        .epoch_sdn_prev_zero_i      (epoch_sdn_prev_zero),
        .epoch_sdn_parked_i         (epoch_parked),
        .core_fence_valid_i         (fence_valid_i[n]),
        .core_fence_ready_o         (fence_ready_o[n]),
        .core_fence_req_i           (fence_req),
        .core_fence_done_o          (fence_done_o[n]),
        .sdn_inval_valid_o          (inval_valid_o[n]),
        .sdn_inval_o                (inval),
        .l2_sdn_inval_ready_i       (inval_ready_i[n]),
        .l2_sdn_inval_busy_i        (inval_busy_i[n])
    );

    assign status_o[n*STATUS_W+:STATUS_W]               = status;
    assign readback_o[n*READBACK_W+:READBACK_W]         = readback;
    assign inval_o[n*INVAL_W+:INVAL_W]                  = inval;
    assign ring_o[n*RING_W+:RING_W]                     = ring[n];
    assign epoch_bump_valid_o[n]                        = epoch_bump_valid;
    assign epoch_bump_enclave_o[n*ENCLAVE_W+:ENCLAVE_W] = epoch_bump.enclave;
    assign sdn_bump_valid_o[n]                          = sdn_epoch_bump_valid;
    assign sdn_bump_enclave_o[n*ENCLAVE_W+:ENCLAVE_W]   = sdn_epoch_bump_enclave;
    assign sdn_bump_ready_o[n]                          = epoch_sdn_bump_ready;
    assign parked_o[n]                                  = epoch_parked[readback_enclave];

    logic unused_accept;
    assign unused_accept = epoch_tlb_accept;
  end

endmodule
