// Assertions on the ring node, the bump port and the fence sequencer

module pgo_sdn_checker
  import pgo_pkg::*;
#(
    parameter int unsigned RING_NODES = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic       [   NODE_W-1:0] node_id_i,
    input ring_msg_t                  ring_i,
    input ring_msg_t                  ring_o,
    input logic                       ring_quiesce_i,
    input logic                       regs_sdn_bump_valid_i,
    input logic                       sdn_regs_bump_ready_o,
    input logic       [ENCLAVE_W-1:0] regs_sdn_bump_enclave_i,
    input logic                       regs_sdn_shootdown_valid_i,
    input logic                       sdn_regs_shootdown_accept_o,
    input sd_status_t                 sdn_regs_status_o,
    input logic                       sdn_epoch_bump_valid_o,
    input logic       [ENCLAVE_W-1:0] sdn_epoch_bump_enclave_o,
    input logic                       epoch_sdn_bump_ready_i,
    input logic                       epoch_bump_valid_i,
    input bump_t                      epoch_bump_i,
    input logic       [ ENCLAVES-1:0] epoch_sdn_parked_i,
    input logic                       core_fence_valid_i,
    input logic                       core_fence_ready_o,
    input fence_req_t                 core_fence_req_i,
    input logic                       core_fence_done_o,
    input logic                       sdn_inval_valid_o,
    input inval_t                     sdn_inval_o,
    input logic                       l2_sdn_inval_ready_i,
    input logic                       l2_sdn_inval_busy_i
);

  localparam int unsigned TRIP_W = $clog2(RING_NODES + 1);
  localparam int unsigned SHADOW_DEPTH = 8;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  // Own copy of the ring input register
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
  logic own_command;

  assign passing = (seen_q.kind != RING_EMPTY) && (seen_q.initiator != node_id_i);
  assign inserted = (ring_o.kind != RING_EMPTY) && !passing;
  assign own_command = (ring_o.kind == RING_COMMAND) && (ring_o.initiator == node_id_i);

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> (ring_o.kind == RING_EMPTY) &&
      !sdn_epoch_bump_valid_o && !sdn_regs_bump_ready_o && !sdn_regs_shootdown_accept_o &&
      !core_fence_ready_o && !core_fence_done_o && !sdn_inval_valid_o &&
      (sdn_regs_status_o == '0));

  // Ring
  quiesce_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_quiesce_i |-> ring_o.kind == RING_EMPTY);

  // Every message not addressed home is forwarded unchanged, so nothing is overwritten
  forward_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && !ring_quiesce_i && passing |-> ring_o == seen_q);

  // What goes into an empty slot is this node's own message
  insert_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inserted && (ring_o.kind == RING_ACK) |->
      (ring_o.responder == node_id_i) && (ring_o.initiator != node_id_i));

  insert_own_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inserted && (ring_o.kind != RING_ACK) |-> ring_o.initiator == node_id_i);

  // One own command on the ring at a time: it is home or lost within one trip
  logic [TRIP_W-1:0] trip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= '0;
    end else if (own_command) begin
      trip_q <= TRIP_W'(RING_NODES - 1);
    end else if (trip_q != '0) begin
      trip_q <= trip_q - TRIP_W'(1);
    end
  end

  one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_command |-> trip_q == '0);

  // Bump port
  bump_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_epoch_bump_valid_o && !epoch_sdn_bump_ready_i |=>
      sdn_epoch_bump_valid_o && $stable(
      sdn_epoch_bump_enclave_o
  ));

  // EPOCH_BUMP completes in the broadcast cycle of a bump of its enclave, which was taken
  // at the epoch unit's port after the write began, or in a cycle in which its enclave has a
  // parked bump
  logic monitor_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitor_seen_q <= 1'b0;
    end else if (sdn_regs_bump_ready_o) begin
      monitor_seen_q <= 1'b0;
    end else if (regs_sdn_bump_valid_i && sdn_epoch_bump_valid_o && epoch_sdn_bump_ready_i
                 && (sdn_epoch_bump_enclave_o == regs_sdn_bump_enclave_i)) begin
      monitor_seen_q <= 1'b1;
    end
  end

  monitor_bump_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_regs_bump_ready_o && !epoch_sdn_parked_i[regs_sdn_bump_enclave_i]
      |-> regs_sdn_bump_valid_i && monitor_seen_q && epoch_bump_valid_i &&
      (epoch_bump_i.enclave == regs_sdn_bump_enclave_i));

  monitor_parked_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_sdn_bump_valid_i && epoch_sdn_parked_i[regs_sdn_bump_enclave_i] |-> sdn_regs_bump_ready_o);

  // Shootdown status
  accept_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_regs_shootdown_accept_o |-> regs_sdn_shootdown_valid_i && !sdn_regs_status_o.busy);

  busy_from_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      sdn_regs_status_o.busy
  ) |-> $past(
      sdn_regs_shootdown_accept_o
  ));

  status_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sdn_regs_status_o.busy, sdn_regs_status_o.done, sdn_regs_status_o.timeout}
  ));

  // Fences, followed in a shadow queue of their kinds
  logic                    fence_push;
  logic                    inval_taken;
  logic [SHADOW_DEPTH-1:0] shadow_invalidates_q;
  logic [    SHADOW_W-1:0] shadow_head_q;
  logic [    SHADOW_W-1:0] shadow_tail_q;
  logic [      SHADOW_W:0] shadow_fill_q;
  logic                    head_taken_q;
  logic                    head_invalidates;

  assign fence_push = core_fence_valid_i && core_fence_ready_o;
  assign inval_taken = sdn_inval_valid_o && l2_sdn_inval_ready_i;
  assign head_invalidates = shadow_invalidates_q[shadow_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_invalidates_q <= '0;
      shadow_head_q        <= '0;
      shadow_tail_q        <= '0;
      shadow_fill_q        <= '0;
      head_taken_q         <= 1'b0;
    end else begin
      if (fence_push) begin
        shadow_invalidates_q[shadow_tail_q] <= (core_fence_req_i.kind != FENCE_W_INVAL) &&
            (core_fence_req_i.kind != FENCE_INVAL_IR);
        shadow_tail_q <= shadow_tail_q + SHADOW_W'(1);
      end
      if (inval_taken) begin
        head_taken_q <= 1'b1;
      end
      if (core_fence_done_o) begin
        shadow_head_q <= shadow_head_q + SHADOW_W'(1);
        head_taken_q  <= 1'b0;
      end
      if (fence_push && !core_fence_done_o) begin
        shadow_fill_q <= shadow_fill_q + (SHADOW_W + 1)'(1);
      end else if (core_fence_done_o && !fence_push) begin
        shadow_fill_q <= shadow_fill_q - (SHADOW_W + 1)'(1);
      end
    end
  end

  // Only the kind matters here
  logic unused_fence_operands;
  assign unused_fence_operands = ^{core_fence_req_i.virt, core_fence_req_i.addr_valid,
                                   core_fence_req_i.addr, core_fence_req_i.id_valid,
                                   core_fence_req_i.id, core_fence_req_i.vmid};

  fence_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_fence_done_o |-> shadow_fill_q != '0);

  // One command for each fence that invalidates, and none for the others
  fence_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_inval_valid_o |-> (shadow_fill_q != '0) && head_invalidates && !head_taken_q);

  // Done after the command is taken, never in the taking cycle, and only with the L2 idle
  fence_done_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_fence_done_o && head_invalidates |-> head_taken_q && !l2_sdn_inval_busy_i);

  fence_done_not_taking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_taken |-> !core_fence_done_o);

  // The first cycle after the take in which busy is low gives the done
  fence_done_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_taken_q && !l2_sdn_inval_busy_i |-> core_fence_done_o);

  inval_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_inval_valid_o && !l2_sdn_inval_ready_i |=> sdn_inval_valid_o && $stable(
      sdn_inval_o
  ));

  shadow_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_fill_q <= (SHADOW_W + 1)'(SHADOW_DEPTH - 1));

endmodule

bind pgo_sdn pgo_sdn_checker #(.RING_NODES(RING_NODES)) u_sdn_checker (.*);
