// Shootdown ring node. The ring input is registered, and every cycle the node either
// consumes the message in that register (anything whose initiator is this node) or forwards
// it unchanged, and it inserts its own messages only into an empty slot: the reset
// announcement first, then acknowledgments, then its own command. It keeps one pending
// command and one acknowledgment per initiator and the state of the shootdown started here.

module pgo_sdn_ring
  import pgo_pkg::*;
#(
    parameter  int unsigned RING_NODES = 4,
    localparam int unsigned PARTS      = RING_NODES + 1,
    localparam int unsigned OWN_PART   = RING_NODES
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic           [NODE_W-1:0]                node_id_i,
    // Ring
    input  ring_msg_t                                  ring_i,
    output ring_msg_t                                  ring_o,
    input  logic                                       ring_quiesce_i,
    // Monitor
    input  logic                                       regs_sdn_shootdown_valid_i,
    input  shootdown_cmd_t                             regs_sdn_shootdown_i,
    output logic                                       sdn_regs_shootdown_accept_o,
    output sd_status_t                                 sdn_regs_status_o,
    input  logic           [      31:0]                regs_sdn_timeout_i,
    // Local parts: one per initiator's command, and the part of the shootdown started here
    output logic           [ PARTS-1:0]                ring_part_start_o,
    output logic           [ PARTS-1:0]                ring_part_cancel_o,
    output logic           [ PARTS-1:0][ENCLAVE_W-1:0] ring_part_enclave_o,
    input  logic           [ PARTS-1:0]                part_ring_done_i
);

  localparam int unsigned ANNOUNCE_INTERVAL = 64;
  localparam int unsigned RESEND_W = $clog2(ANNOUNCE_INTERVAL);
  localparam logic [RESEND_W-1:0] RESEND_LAST = RESEND_W'(ANNOUNCE_INTERVAL - 2);
  localparam int unsigned TRIP_W = (RING_NODES > 1) ? $clog2(RING_NODES) : 1;
  localparam logic [TRIP_W-1:0] TRIP_LAST = TRIP_W'(RING_NODES - 1);
  localparam int unsigned TIMER_W = 32;
  localparam logic [TIMER_W-1:0] TIMER_ONE = 1;

  typedef enum logic [1:0] {
    ANNOUNCE_SEND,
    ANNOUNCE_OUT,
    ANNOUNCE_HOME
  } announce_e;

  typedef enum logic [1:0] {
    COMMAND_IDLE,
    COMMAND_DUE,
    COMMAND_OUT,
    COMMAND_HOME
  } command_e;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } ack_slot_t;

  logic      running_q;
  ring_msg_t ring_q;

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      ring_q    <= '0;
    end else begin
      running_q <= 1'b1;
      ring_q    <= ring_i;
    end
  end

  // Consume or forward
  logic arrived;
  logic mine;
  logic forward;
  logic command_in;
  logic announce_in;
  logic command_home;
  logic ack_home;
  logic announce_home;

  assign arrived       = running_q && (ring_q.kind != RING_EMPTY);
  assign mine          = ring_q.initiator == node_id_i;
  assign forward       = arrived && !mine;
  assign command_in    = forward && (ring_q.kind == RING_COMMAND);
  assign announce_in   = forward && (ring_q.kind == RING_ANNOUNCE);
  assign command_home  = arrived && mine && (ring_q.kind == RING_COMMAND);
  assign ack_home      = arrived && mine && (ring_q.kind == RING_ACK);
  assign announce_home = arrived && mine && (ring_q.kind == RING_ANNOUNCE);

  // Per-initiator state
  ack_slot_t [RING_NODES-1:0]            ack_q;
  logic      [RING_NODES-1:0][SEQ_W-1:0] pending_seq_q;
  logic      [RING_NODES-1:0]            command_from;
  logic      [RING_NODES-1:0]            announce_from;
  logic      [RING_NODES-1:0]            ack_sent;

  always_comb begin
    for (int i = 0; i < RING_NODES; i++) begin
      command_from[i]  = command_in && (ring_q.initiator == NODE_W'(i));
      announce_from[i] = announce_in && (ring_q.initiator == NODE_W'(i));
    end
  end

  // Own shootdown state
  announce_e                  announce_q;
  logic      [  RESEND_W-1:0] resend_q;
  logic                       busy_q;
  logic                       done_q;
  logic                       timeout_q;
  logic                       scope_all_q;
  logic      [ ENCLAVE_W-1:0] enclave_q;
  logic      [     SEQ_W-1:0] seq_q;
  command_e                   command_q;
  logic      [    TRIP_W-1:0] trip_q;
  logic      [RING_NODES-1:0] acked_q;
  logic                       own_done_q;
  logic      [   TIMER_W-1:0] timer_q;
  logic                       timer_on_q;

  logic                       accept;
  logic                       own_done_now;
  logic                       ack_counted;
  logic      [RING_NODES-1:0] acked_now;
  logic      [RING_NODES-1:0] self_mask;
  logic                       finish;
  logic                       expire;

  assign accept = regs_sdn_shootdown_valid_i && running_q && (announce_q == ANNOUNCE_HOME) && !busy_q;
  assign sdn_regs_shootdown_accept_o = accept;

  // An acknowledgment counts only with the current sequence number and once the command
  // has come home, because a real acknowledgment always follows the command round the ring
  // and one arriving earlier belongs to an older shootdown.
  assign ack_counted = ack_home && busy_q && scope_all_q && (ring_q.seq == seq_q)
                       && (command_q == COMMAND_HOME);

  always_comb begin
    for (int i = 0; i < RING_NODES; i++) begin
      self_mask[i] = node_id_i == NODE_W'(i);
      acked_now[i] = acked_q[i] || self_mask[i]
                     || (ack_counted && (ring_q.responder == NODE_W'(i)));
    end
  end

  assign own_done_now = own_done_q || part_ring_done_i[OWN_PART];
  assign finish = busy_q && own_done_now
                  && (!scope_all_q || ((command_q == COMMAND_HOME) && (&acked_now)));

  // Insertion into an empty slot
  logic                   slot_free;
  logic                   offer_announce;
  logic                   offer_ack;
  logic                   offer_command;
  logic                   send_announce;
  logic                   send_ack;
  logic                   send_command;
  ring_msg_t              ring_next;
  logic      [NODE_W-1:0] ack_pick;
  logic                   ack_any;

  always_comb begin
    ack_any  = 1'b0;
    ack_pick = '0;
    for (int i = RING_NODES - 1; i >= 0; i--) begin
      if (ack_q[i].valid) begin
        ack_any  = 1'b1;
        ack_pick = NODE_W'(i);
      end
    end
  end

  // The offers leave out quiesce, which gates only the output and the state updates, so the
  // quiesce input stays off the insertion mux on its way to the ring output.
  assign offer_announce = !forward && (announce_q == ANNOUNCE_SEND);
  assign offer_ack = !forward && (announce_q != ANNOUNCE_SEND) && ack_any;
  assign offer_command = !forward && (announce_q != ANNOUNCE_SEND) && !ack_any
                         && (command_q == COMMAND_DUE);

  assign slot_free = running_q && !ring_quiesce_i;
  assign send_announce = slot_free && offer_announce;
  assign send_ack = slot_free && offer_ack;
  assign send_command = slot_free && offer_command;

  // A timeout waits while the command is on the ring, from the cycle it is sent, so that a
  // new shootdown never puts a second command of this node on it
  assign expire = busy_q && !finish && timer_on_q && (timer_q == TIMER_ONE)
                  && (command_q != COMMAND_OUT) && !send_command;

  always_comb begin
    for (int i = 0; i < RING_NODES; i++) begin
      ack_sent[i] = send_ack && (ack_pick == NODE_W'(i));
    end
  end

  always_comb begin
    ring_next = '0;
    if (forward) begin
      ring_next = ring_q;
    end else if (offer_announce) begin
      ring_next.kind      = RING_ANNOUNCE;
      ring_next.initiator = node_id_i;
      ring_next.responder = node_id_i;
    end else if (offer_ack) begin
      ring_next.kind      = RING_ACK;
      ring_next.initiator = ack_pick;
      ring_next.responder = node_id_i;
      ring_next.seq       = ack_q[ack_pick].seq;
    end else if (offer_command) begin
      ring_next.kind      = RING_COMMAND;
      ring_next.initiator = node_id_i;
      ring_next.responder = node_id_i;
      ring_next.seq       = seq_q;
      ring_next.enclave   = enclave_q;
    end
  end

  assign ring_o = slot_free ? ring_next : '0;

  // Local parts
  always_comb begin
    for (int i = 0; i < RING_NODES; i++) begin
      ring_part_start_o[i]   = command_from[i];
      ring_part_cancel_o[i]  = announce_from[i];
      ring_part_enclave_o[i] = ring_q.enclave;
    end
    ring_part_start_o[OWN_PART]   = accept;
    ring_part_cancel_o[OWN_PART]  = 1'b0;
    ring_part_enclave_o[OWN_PART] = regs_sdn_shootdown_i.enclave;
  end

  // Pending commands and acknowledgments
  // A new command replaces the old one of its initiator, and an announcement drops both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q         <= '0;
      pending_seq_q <= '0;
    end else begin
      for (int i = 0; i < RING_NODES; i++) begin
        if (command_from[i]) begin
          pending_seq_q[i] <= ring_q.seq;
        end
        if (command_from[i] || announce_from[i]) begin
          ack_q[i].valid <= 1'b0;
        end else if (part_ring_done_i[i]) begin
          ack_q[i].valid <= 1'b1;
          ack_q[i].seq   <= pending_seq_q[i];
        end else if (ack_sent[i]) begin
          ack_q[i].valid <= 1'b0;
        end
      end
    end
  end

  // Reset announcement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announce_q <= ANNOUNCE_SEND;
      resend_q   <= '0;
    end else begin
      case (announce_q)
        ANNOUNCE_SEND: begin
          if (send_announce) begin
            announce_q <= ANNOUNCE_OUT;
            resend_q   <= '0;
          end
        end
        ANNOUNCE_OUT: begin
          if (announce_home) begin
            announce_q <= ANNOUNCE_HOME;
          end else if (resend_q == RESEND_LAST) begin
            announce_q <= ANNOUNCE_SEND;
          end else begin
            resend_q <= resend_q + RESEND_W'(1);
          end
        end
        default: begin
          announce_q <= ANNOUNCE_HOME;
        end
      endcase
    end
  end

  // Shootdown started here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      timeout_q   <= 1'b0;
      scope_all_q <= 1'b0;
      enclave_q   <= '0;
      seq_q       <= '0;
      command_q   <= COMMAND_IDLE;
      trip_q      <= '0;
      acked_q     <= '0;
      own_done_q  <= 1'b0;
      timer_q     <= '0;
      timer_on_q  <= 1'b0;
    end else begin
      if (accept) begin
        busy_q      <= 1'b1;
        done_q      <= 1'b0;
        timeout_q   <= 1'b0;
        scope_all_q <= regs_sdn_shootdown_i.scope_all;
        enclave_q   <= regs_sdn_shootdown_i.enclave;
        acked_q     <= '0;
        own_done_q  <= 1'b0;
        timer_q     <= regs_sdn_timeout_i;
        timer_on_q  <= regs_sdn_timeout_i != '0;
        if (regs_sdn_shootdown_i.scope_all) begin
          seq_q     <= seq_q + SEQ_W'(1);
          command_q <= COMMAND_DUE;
        end else begin
          command_q <= COMMAND_IDLE;
        end
      end else begin
        if (finish) begin
          busy_q    <= 1'b0;
          done_q    <= 1'b1;
          command_q <= COMMAND_IDLE;
        end else if (expire) begin
          busy_q    <= 1'b0;
          timeout_q <= 1'b1;
          command_q <= COMMAND_IDLE;
        end else begin
          case (command_q)
            COMMAND_DUE: begin
              if (send_command) begin
                command_q <= COMMAND_OUT;
                trip_q    <= TRIP_LAST;
              end
            end
            COMMAND_OUT: begin
              if (command_home && (ring_q.seq == seq_q)) begin
                command_q <= COMMAND_HOME;
              end else if (trip_q == '0) begin
                // Lost in a node that was reset; the timeout ends the shootdown
                command_q <= COMMAND_IDLE;
              end else begin
                trip_q <= trip_q - TRIP_W'(1);
              end
            end
            default: begin
            end
          endcase
        end
        if (busy_q && part_ring_done_i[OWN_PART]) begin
          own_done_q <= 1'b1;
        end
        if (ack_counted) begin
          acked_q <= acked_q | (RING_NODES'(1) << ring_q.responder);
        end
        if (busy_q && timer_on_q && (timer_q != TIMER_ONE)) begin
          timer_q <= timer_q - TIMER_ONE;
        end
      end
    end
  end

  assign sdn_regs_status_o.busy    = busy_q;
  assign sdn_regs_status_o.done    = done_q;
  assign sdn_regs_status_o.timeout = timeout_q;

endmodule
