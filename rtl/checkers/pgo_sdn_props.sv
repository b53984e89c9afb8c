// Ring acknowledgments of one node, as in the ring proof

module pgo_sdn_props
  import pgo_pkg::*;
#(
    parameter int unsigned RING_NODES = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [   NODE_W-1:0] node_id_i,
    input ring_msg_t                      ring_i,
    input ring_msg_t                      ring_o,
    input logic                           regs_sdn_shootdown_valid_i,
    input shootdown_cmd_t                 regs_sdn_shootdown_i,
    input logic                           sdn_regs_shootdown_accept_o,
    input sd_status_t                     sdn_regs_status_o,
    input logic                           sdn_epoch_bump_valid_o,
    input logic           [ENCLAVE_W-1:0] sdn_epoch_bump_enclave_o,
    input logic                           epoch_sdn_bump_ready_i,
    input logic           [ ENCLAVES-1:0] epoch_sdn_prev_zero_i
);

  // Ring register and what passes through it
  logic      running_q;
  ring_msg_t seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      seen_q    <= '0;
    end else begin
      running_q <= 1'b1;
      seen_q    <= ring_i;
    end
  end

  logic passing;
  logic inserted;
  logic ack_out;
  logic ack_home;

  assign passing  = running_q && (seen_q.kind != RING_EMPTY) && (seen_q.initiator != node_id_i);
  assign inserted = (ring_o.kind != RING_EMPTY) && !passing;
  assign ack_out  = inserted && (ring_o.kind == RING_ACK);
  assign ack_home = running_q && (seen_q.kind == RING_ACK) && (seen_q.initiator == node_id_i);

  // Bump port
  logic taken;

  assign taken = sdn_epoch_bump_valid_o && epoch_sdn_bump_ready_i;

  // Responder: one acknowledgment for each command that passed, after a bump taken since the
  // command arrived and a later cycle in which the epoch unit reported the enclave drained
  for (genvar i = 0; i < RING_NODES; i++) begin : g_initiator
    localparam logic [NODE_W-1:0] INITIATOR = NODE_W'(i);

    logic                 command_in;
    logic                 announce_in;
    logic                 ack_sent;
    logic                 owed_q;
    logic [    SEQ_W-1:0] owed_seq_q;
    logic [ENCLAVE_W-1:0] owed_enclave_q;
    logic                 taken_q;
    logic                 drained_q;

    assign command_in = passing && (seen_q.kind == RING_COMMAND) && (seen_q.initiator == INITIATOR);
    assign announce_in = passing && (seen_q.kind == RING_ANNOUNCE) && (seen_q.initiator == INITIATOR);
    assign ack_sent = ack_out && (ring_o.initiator == INITIATOR);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q         <= 1'b0;
        owed_seq_q     <= '0;
        owed_enclave_q <= '0;
        taken_q        <= 1'b0;
        drained_q      <= 1'b0;
      end else begin
        if (command_in) begin
          owed_q         <= 1'b1;
          owed_seq_q     <= seen_q.seq;
          owed_enclave_q <= seen_q.enclave;
          taken_q        <= 1'b0;
          drained_q      <= 1'b0;
        end else begin
          if (announce_in || ack_sent) begin
            owed_q <= 1'b0;
          end
          if (owed_q && taken && (sdn_epoch_bump_enclave_o == owed_enclave_q)) begin
            taken_q <= 1'b1;
          end
          if (taken_q && epoch_sdn_prev_zero_i[owed_enclave_q]) begin
            drained_q <= 1'b1;
          end
        end
      end
    end

    ack_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_sent |-> owed_q && (ring_o.seq == owed_seq_q) && (ring_o.responder == node_id_i));

    ack_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ack_sent |-> drained_q);
  end

  // Initiator: each responder's acknowledgment of the current command counts once, and a
  // shootdown of scope all is DONE only with every other node's
  logic                  sweep_q;
  logic                  home_q;
  logic [     SEQ_W-1:0] sweep_seq_q;
  logic [RING_NODES-1:0] heard_q;
  logic                  busy_q;
  logic                  command_sent;
  logic                  command_back;
  logic                  ack_current;
  logic [RING_NODES-1:0] others;

  assign command_sent = inserted && (ring_o.kind == RING_COMMAND);
  assign command_back = running_q && (seen_q.kind == RING_COMMAND)
                        && (seen_q.initiator == node_id_i) && (seen_q.seq == sweep_seq_q);
  assign ack_current  = ack_home && sdn_regs_status_o.busy && sweep_q && home_q
                        && (seen_q.seq == sweep_seq_q);

  always_comb begin
    for (int r = 0; r < RING_NODES; r++) begin
      others[r] = node_id_i != NODE_W'(r);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b0;
      home_q      <= 1'b0;
      sweep_seq_q <= '0;
      heard_q     <= '0;
      busy_q      <= 1'b0;
    end else begin
      busy_q <= sdn_regs_status_o.busy;
      if (sdn_regs_shootdown_accept_o) begin
        sweep_q <= regs_sdn_shootdown_i.scope_all;
        home_q  <= 1'b0;
        heard_q <= '0;
      end else begin
        if (command_sent) begin
          sweep_seq_q <= ring_o.seq;
        end
        if (command_back) begin
          home_q <= 1'b1;
        end
        if (ack_current) begin
          heard_q[seen_q.responder] <= 1'b1;
        end
      end
    end
  end

  ack_counted_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_current |-> !heard_q[seen_q.responder] && others[seen_q.responder]);

  done_all_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !sdn_regs_status_o.busy && sdn_regs_status_o.done && sweep_q
      |-> (heard_q & others) == others);

  logic unused_request;
  assign unused_request = ^{regs_sdn_shootdown_valid_i, regs_sdn_shootdown_i.enclave,
                            ring_o.enclave, sdn_regs_status_o.timeout};

endmodule

bind pgo_sdn pgo_sdn_props #(.RING_NODES(RING_NODES)) u_sdn_props (.*);
