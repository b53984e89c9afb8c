// Proof harness for the shootdown ring: three ring nodes with an abstract epoch unit each
//
// We follow every message class on the ring (a command or an announcement of each initiator,
// an acknowledgment of each initiator and responder) with a ghost count, and check it against
// the ring registers, so a message that is dropped, overwritten or doubled fails. Every node
// runs from the first cycle after reset. Timeouts, quiesce and fences are off, and enclaves
// are drawn from two values.
//
// The epoch unit is reduced to its handshake with the ring node. It takes a bump whenever the
// free stall input is low and marks the enclave pending, which merges later bumps of it. A
// free fire input lets one pending bump take effect, with its broadcast in the next cycle,
// as the real unit does once the checks have drained or a parked bump's previous counter has
// emptied. Prev-zero is low for an enclave while a bump of it is pending or in broadcast, and
// for as long as a free flag says that the previous counter is not empty. That flag may only
// be raised at the end of the broadcast cycle or of the cycle after, when the counter move
// and the late captures land. The epoch proof checks these drain and pending rules on the
// real unit. The abstract unit never reports a bump as parked, so here EPOCH_BUMP always
// completes at the broadcast that serves it.

module pgo_sdn_formal
  import pgo_pkg::*;
#(
    localparam int unsigned NODES          = 3,
    localparam int unsigned PROOF_ENCLAVES = 2
) (
    input logic                                           clk_i,
    input logic           [NODES-1:0]                     shootdown_valid_i,
    input shootdown_cmd_t [NODES-1:0]                     shootdown_i,
    input logic           [NODES-1:0]                     bump_valid_i,
    input logic           [NODES-1:0][     ENCLAVE_W-1:0] bump_enclave_i,
    input logic           [NODES-1:0]                     stall_i,
    input logic           [NODES-1:0]                     fire_i,
    input logic           [NODES-1:0]                     fire_enclave_i,
    input logic           [NODES-1:0][PROOF_ENCLAVES-1:0] previous_set_i,
    input logic           [NODES-1:0][PROOF_ENCLAVES-1:0] previous_clear_i
);

  // Cycles from the later of the accept and the last cycle in which a node stalled its bump
  // port, held a bump pending without firing one, held the enclave's previous counter, or
  // had an EPOCH_BUMP of the enclave waiting, to DONE
  localparam int unsigned DONE_BOUND = 24;
  localparam int unsigned WAIT_W = 6;

  // Reset in the first cycle only
  logic rst_ni;
  // The proof starts from this value, so reset is held in the first cycle only.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET
  logic started_q = 1'b0;
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Ring of nodes
  ring_msg_t  [NODES-1:0]                     ring;
  logic       [NODES-1:0]                     bump_ready;
  logic       [NODES-1:0]                     shootdown_accept;
  sd_status_t [NODES-1:0]                     status;
  logic       [NODES-1:0]                     epoch_bump_valid;
  logic       [NODES-1:0][     ENCLAVE_W-1:0] epoch_bump_enclave;
  logic       [NODES-1:0]                     epoch_ready;
  logic       [NODES-1:0][      ENCLAVES-1:0] prev_zero;

  // Abstract epoch units
  logic       [NODES-1:0]                     running_q;
  logic       [NODES-1:0]                     broadcast_q;
  logic       [NODES-1:0][     ENCLAVE_W-1:0] broadcast_enclave_q;
  logic       [NODES-1:0]                     bumped_q;
  logic       [NODES-1:0][     ENCLAVE_W-1:0] bumped_enclave_q;
  logic       [NODES-1:0][PROOF_ENCLAVES-1:0] previous_busy_q;
  logic       [NODES-1:0][PROOF_ENCLAVES-1:0] pending_q;
  logic       [NODES-1:0]                     taken;
  logic       [NODES-1:0]                     fire;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic   fence_ready;
    logic   fence_done;
    logic   inval_valid;
    inval_t inval;

    pgo_sdn #(
        .RING_NODES(NODES)
    ) u_sdn (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni),
        .node_id_i                  (NODE_W'(n)),
        .ring_i                     (ring[(n+NODES-1)%NODES]),
        .ring_o                     (ring[n]),
        .ring_quiesce_i             (1'b0),
        .regs_sdn_bump_valid_i      (bump_valid_i[n]),
        .sdn_regs_bump_ready_o      (bump_ready[n]),
        .regs_sdn_bump_enclave_i    (bump_enclave_i[n]),
        .regs_sdn_shootdown_valid_i (shootdown_valid_i[n]),
        .regs_sdn_shootdown_i       (shootdown_i[n]),
        .sdn_regs_shootdown_accept_o(shootdown_accept[n]),
        .sdn_regs_status_o          (status[n]),
        .regs_sdn_timeout_i         (32'd0),
        .sdn_epoch_bump_valid_o     (epoch_bump_valid[n]),
        .sdn_epoch_bump_enclave_o   (epoch_bump_enclave[n]),
        .epoch_sdn_bump_ready_i     (epoch_ready[n]),
        .epoch_bump_valid_i         (broadcast_q[n]),
        .epoch_bump_i               (broadcast_enclave_q[n]),
        .epoch_sdn_prev_zero_i      (prev_zero[n]),
        .epoch_sdn_parked_i         ('0),
        .core_fence_valid_i         (1'b0),
        .core_fence_ready_o         (fence_ready),
        .core_fence_req_i           ('0),
        .core_fence_done_o          (fence_done),
        .sdn_inval_valid_o          (inval_valid),
        .sdn_inval_o                (inval),
        .l2_sdn_inval_ready_i       (1'b1),
        .l2_sdn_inval_busy_i        (1'b0)
    );

    logic unused_fence;
    assign unused_fence = ^{fence_ready, fence_done, inval_valid, inval};

    assign epoch_ready[n] = running_q[n] && !stall_i[n];
    assign taken[n] = epoch_bump_valid[n] && epoch_ready[n];
    assign fire[n] = fire_i[n] && pending_q[n][fire_enclave_i[n]] && !broadcast_q[n];

    always_comb begin
      prev_zero[n] = '1;
      for (int e = 0; e < PROOF_ENCLAVES; e++) begin
        prev_zero[n][e] = !previous_busy_q[n][e] && !pending_q[n][e]
                          && !(broadcast_q[n] && (broadcast_enclave_q[n] == ENCLAVE_W'(e)));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        running_q[n]           <= 1'b0;
        broadcast_q[n]         <= 1'b0;
        broadcast_enclave_q[n] <= '0;
        bumped_q[n]            <= 1'b0;
        bumped_enclave_q[n]    <= '0;
        previous_busy_q[n]     <= '0;
        pending_q[n]           <= '0;
      end else begin
        running_q[n]   <= 1'b1;
        broadcast_q[n] <= fire[n];
        bumped_q[n]    <= broadcast_q[n];
        if (fire[n]) begin
          broadcast_enclave_q[n] <= ENCLAVE_W'(fire_enclave_i[n]);
        end
        for (int e = 0; e < PROOF_ENCLAVES; e++) begin
          // A bump taken while its enclave's bump fires merges into that one
          if (fire[n] && (fire_enclave_i[n] == e[0])) begin
            pending_q[n][e] <= 1'b0;
          end else if (taken[n] && (epoch_bump_enclave[n] == ENCLAVE_W'(e))) begin
            pending_q[n][e] <= 1'b1;
          end
        end
        if (broadcast_q[n]) begin
          bumped_enclave_q[n] <= broadcast_enclave_q[n];
        end
        for (int e = 0; e < PROOF_ENCLAVES; e++) begin
          if ((broadcast_q[n] && (broadcast_enclave_q[n] == ENCLAVE_W'(e)))
              || (bumped_q[n] && (bumped_enclave_q[n] == ENCLAVE_W'(e)))) begin
            previous_busy_q[n][e] <= previous_busy_q[n][e] || previous_set_i[n][e];
          end else if (previous_clear_i[n][e]) begin
            previous_busy_q[n][e] <= 1'b0;
          end
        end
      end
    end
  end

  // Monitor: two enclaves, EPOCH_BUMP held until taken
  logic [NODES-1:0]                bump_wait_q;
  logic [NODES-1:0][ENCLAVE_W-1:0] bump_wait_enclave_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bump_wait_q <= '0;
    end else begin
      bump_wait_q         <= bump_valid_i & ~bump_ready;
      bump_wait_enclave_q <= bump_enclave_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int n = 0; n < NODES; n++) begin
        assume (shootdown_i[n].enclave < ENCLAVE_W'(PROOF_ENCLAVES));
        assume (bump_enclave_i[n] < ENCLAVE_W'(PROOF_ENCLAVES));
        if (bump_wait_q[n]) begin
          assume (bump_valid_i[n] && (bump_enclave_i[n] == bump_wait_enclave_q[n]));
        end
      end
    end
  end

  // Ring registers, as every node holds them
  ring_msg_t [NODES-1:0] seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        seen_q[n] <= ring[(n+NODES-1)%NODES];
      end
    end
  end

  logic [NODES-1:0] passing;
  logic [NODES-1:0] inserted;
  logic [NODES-1:0] consumed;

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      passing[n]  = (seen_q[n].kind != RING_EMPTY) && (seen_q[n].initiator != NODE_W'(n));
      inserted[n] = (ring[n].kind != RING_EMPTY) && !passing[n];
      consumed[n] = (seen_q[n].kind != RING_EMPTY) && (seen_q[n].initiator == NODE_W'(n));
    end
  end

  // Message classes in flight
  logic [NODES-1:0][      1:0]      command_count_q;
  logic [NODES-1:0][      1:0]      announce_count_q;
  logic [NODES-1:0][NODES-1:0][1:0] ack_count_q;
  logic [NODES-1:0][      1:0]      command_on_ring;
  logic [NODES-1:0][      1:0]      announce_on_ring;
  logic [NODES-1:0][NODES-1:0][1:0] ack_on_ring;
  logic [NODES-1:0][      1:0]      command_in;
  logic [NODES-1:0][      1:0]      command_out;
  logic [NODES-1:0][      1:0]      announce_in;
  logic [NODES-1:0][      1:0]      announce_out;
  logic [NODES-1:0][NODES-1:0][1:0] ack_in;
  logic [NODES-1:0][NODES-1:0][1:0] ack_out;

  function automatic logic is_class(ring_msg_t msg, ring_kind_e kind, int initiator, int responder);
    return (msg.kind == kind) && (msg.initiator == NODE_W'(initiator))
           && ((kind != RING_ACK) || (msg.responder == NODE_W'(responder)));
  endfunction

  always_comb begin
    command_on_ring  = '0;
    announce_on_ring = '0;
    ack_on_ring      = '0;
    command_in       = '0;
    command_out      = '0;
    announce_in      = '0;
    announce_out     = '0;
    ack_in           = '0;
    ack_out          = '0;
    for (int i = 0; i < NODES; i++) begin
      for (int n = 0; n < NODES; n++) begin
        command_on_ring[i] += 2'(is_class(seen_q[n], RING_COMMAND, i, 0));
        announce_on_ring[i] += 2'(is_class(seen_q[n], RING_ANNOUNCE, i, 0));
        command_in[i] += 2'(inserted[n] && is_class(ring[n], RING_COMMAND, i, 0));
        announce_in[i] += 2'(inserted[n] && is_class(ring[n], RING_ANNOUNCE, i, 0));
        command_out[i] += 2'(consumed[n] && is_class(seen_q[n], RING_COMMAND, i, 0));
        announce_out[i] += 2'(consumed[n] && is_class(seen_q[n], RING_ANNOUNCE, i, 0));
        for (int r = 0; r < NODES; r++) begin
          ack_on_ring[i][r] += 2'(is_class(seen_q[n], RING_ACK, i, r));
          ack_in[i][r] += 2'(inserted[n] && is_class(ring[n], RING_ACK, i, r));
          ack_out[i][r] += 2'(consumed[n] && is_class(seen_q[n], RING_ACK, i, r));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      command_count_q  <= '0;
      announce_count_q <= '0;
      ack_count_q      <= '0;
    end else begin
      for (int i = 0; i < NODES; i++) begin
        command_count_q[i]  <= command_count_q[i] + command_in[i] - command_out[i];
        announce_count_q[i] <= announce_count_q[i] + announce_in[i] - announce_out[i];
        for (int r = 0; r < NODES; r++) begin
          ack_count_q[i][r] <= ack_count_q[i][r] + ack_in[i][r] - ack_out[i][r];
        end
      end
    end
  end

  // Shootdowns and their acknowledgments, per initiator
  logic [NODES-1:0]                busy_q;
  logic [NODES-1:0]                sweep_q;
  logic [NODES-1:0][ENCLAVE_W-1:0] sweep_enclave_q;
  logic [NODES-1:0][    SEQ_W-1:0] sweep_seq_q;
  logic [NODES-1:0]                command_sent_q;
  logic [NODES-1:0][    NODES-1:0] command_seen_q;
  logic [NODES-1:0][    NODES-1:0] taken_for_q;
  logic [NODES-1:0][    NODES-1:0] moved_for_q;
  logic [NODES-1:0][    NODES-1:0] drained_for_q;
  logic [NODES-1:0][    NODES-1:0] acked_q;
  logic [NODES-1:0][   WAIT_W-1:0] wait_q;
  logic [NODES-1:0]                blocked;
  logic [NODES-1:0][    NODES-1:0] command_arrives;

  always_comb begin
    for (int i = 0; i < NODES; i++) begin
      blocked[i] = 1'b0;
      for (int n = 0; n < NODES; n++) begin
        command_arrives[i][n] = passing[n] && is_class(seen_q[n], RING_COMMAND, i, 0);
        blocked[i] = blocked[i] || stall_i[n] || ((pending_q[n] != '0) && !fire[n])
                     || previous_busy_q[n][sweep_enclave_q[i][0]]
                     || (bump_valid_i[n] && (bump_enclave_i[n] == sweep_enclave_q[i]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_q        <= '0;
      command_sent_q <= '0;
      command_seen_q <= '0;
      taken_for_q    <= '0;
      moved_for_q    <= '0;
      drained_for_q  <= '0;
      acked_q        <= '0;
      wait_q         <= '0;
      busy_q         <= '0;
    end else begin
      for (int i = 0; i < NODES; i++) begin
        busy_q[i] <= status[i].busy;
        if (shootdown_accept[i]) begin
          sweep_q[i]         <= shootdown_i[i].scope_all;
          sweep_enclave_q[i] <= shootdown_i[i].enclave;
          command_sent_q[i]  <= 1'b0;
          command_seen_q[i]  <= '0;
          taken_for_q[i]     <= '0;
          moved_for_q[i]     <= '0;
          drained_for_q[i]   <= '0;
          acked_q[i]         <= '0;
        end
        if (inserted[i] && is_class(ring[i], RING_COMMAND, i, 0)) begin
          command_sent_q[i] <= 1'b1;
          sweep_seq_q[i]    <= ring[i].seq;
        end
        for (int r = 0; r < NODES; r++) begin
          // A bump taken after the command arrived, its counter move, then prev-zero
          if (command_arrives[i][r]) begin
            command_seen_q[i][r] <= 1'b1;
            taken_for_q[i][r]    <= 1'b0;
            moved_for_q[i][r]    <= 1'b0;
            drained_for_q[i][r]  <= 1'b0;
          end else begin
            if (command_seen_q[i][r] && taken[r]
                && (epoch_bump_enclave[r] == sweep_enclave_q[i])) begin
              taken_for_q[i][r] <= 1'b1;
            end
            if (taken_for_q[i][r] && broadcast_q[r]
                && (broadcast_enclave_q[r] == sweep_enclave_q[i])) begin
              moved_for_q[i][r] <= 1'b1;
            end
            if (moved_for_q[i][r] && prev_zero[r][sweep_enclave_q[i]]) begin
              drained_for_q[i][r] <= 1'b1;
            end
          end
          if (inserted[r] && is_class(ring[r], RING_ACK, i, r)) begin
            acked_q[i][r] <= 1'b1;
          end
        end
        if (shootdown_accept[i] || blocked[i]) begin
          wait_q[i] <= '0;
        end else if (status[i].busy && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // The framing properties are proved unbounded, and the acknowledgment and bound
  // properties to the depths of their own proofs
`ifndef RING_BOUNDED
  // Nothing lost, doubled or changed on the ring
  for (genvar n = 0; n < NODES; n++) begin : g_forward
    always_comb begin
      if (rst_ni && passing[n]) begin
        forward_unchanged : assert (ring[n] == seen_q[n]);
      end
    end
  end

  for (genvar i = 0; i < NODES; i++) begin : g_initiator
    always_comb begin
      if (rst_ni) begin
        command_conserved : assert (command_count_q[i] == command_on_ring[i]);
        announce_conserved : assert (announce_count_q[i] == announce_on_ring[i]);
        command_single : assert (command_count_q[i] <= 2'd1);
        announce_single : assert (announce_count_q[i] <= 2'd1);
        no_timeout : assert (!status[i].timeout);
        if (busy_q[i] && !status[i].busy) begin
          done_only_by_finish : assert (status[i].done);
          done_all_acked : assert (!sweep_q[i] || ((acked_q[i] | (NODES'(1) << i)) == '1));
        end
      end
    end

    for (genvar r = 0; r < NODES; r++) begin : g_responder
      always_comb begin
        if (rst_ni) begin
          ack_conserved : assert (ack_count_q[i][r] == ack_on_ring[i][r]);
          ack_single : assert (ack_count_q[i][r] <= 2'd1);
        end
      end
    end
  end
`endif

`ifdef RING_DONE
  // DONE within the bound
  for (genvar i = 0; i < NODES; i++) begin : g_done
    always_comb begin
      if (rst_ni) begin
        done_in_bound : assert (!status[i].busy || (wait_q[i] < WAIT_W'(DONE_BOUND)));
      end
    end
  end
`endif

`ifdef RING_ACKS
  for (genvar i = 0; i < NODES; i++) begin : g_initiator
    for (genvar r = 0; r < NODES; r++) begin : g_responder
      // Every acknowledgment home by DONE
      always_comb begin
        if (rst_ni && busy_q[i] && !status[i].busy) begin
          done_acks_home : assert (ack_count_q[i][r] == '0);
        end
      end

      // Every responder acknowledges each command exactly once, after bumping for it and
      // seeing its previous counter drained, with the command's sequence number
      always_comb begin
        if (rst_ni && inserted[r] && is_class(ring[r], RING_ACK, i, r)) begin
          ack_for_current :
          assert (status[i].busy && sweep_q[i] && command_seen_q[i][r]
                                    && (ring[r].seq == sweep_seq_q[i]));
          ack_once : assert (!acked_q[i][r]);
          ack_drained : assert (drained_for_q[i][r]);
        end
      end
    end
  end
`endif

endmodule
