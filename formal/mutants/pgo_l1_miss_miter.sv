// Equivalence miter of the miss path of a first-level TLB and its mutated copy
//
// The miss slots and fill ports of both designs run side by side on the same inputs, from one
// reset and with equal values in the registers that have none. Every output and every register
// pair are asserted equal, which makes the property inductive. The rest of pgo_l1_tlb is the
// same in both designs and only feeds these inputs, so equal outputs here make the TLBs equal.
// MUTANT names the mutant and so the one L2 fact that it relies on, and only that is assumed:
// for m02 that a valid lane never carries status code 3, for m05 that a lane of this TLB
// answers a lookup that one of its channels was granted in the cycle before, with that
// channel's slot. pgo_l2_lanes.sby proves both on the L2.

module pgo_l1_miss_miter
  import pgo_pkg::*;
#(
    parameter  bit          IS_DTLB  = 1'b0,
    parameter  int unsigned MUTANT   = 2,
    localparam int unsigned SLOTS    = IS_DTLB ? DTLB_SLOTS : ITLB_SLOTS,
    localparam int unsigned PORTS    = IS_DTLB ? 2 : 1,
    localparam int unsigned CHANNELS = IS_DTLB ? 2 : 1,
    localparam int unsigned WRITES   = IS_DTLB ? 2 : 1,
    localparam int unsigned PROBES   = CHANNELS + 1
) (
    input logic clk_i,

    input logic            [   PORTS-1:0] alloc_valid_i,
    input xlate_req_t      [   PORTS-1:0] alloc_req_i,
    input xlate_ctx_t      [   PORTS-1:0] alloc_ctx_i,
    input logic            [   PORTS-1:0] alloc_force_walk_i,
    input logic            [   PORTS-1:0] alloc_out_of_range_i,
    input logic            [   PORTS-1:0] port_accept_i,
    input logic            [CHANNELS-1:0] l2_req_ready_i,
    input logic            [         1:0] l2_lookup_valid_i,
    input l2_lookup_resp_t [         1:0] l2_lookup_resp_i,
    input logic                           l2_walk_valid_i,
    input l2_walk_resp_t                  l2_walk_resp_i,
    input logic                           l2_queue_freed_i,
    input logic                           bump_valid_i,
    input logic                           inval_taken_i,
    input inval_t                         inval_i
);

  // Reset in the first cycle only
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Outputs of both designs
  typedef struct packed {
    logic [PORTS-1:0]                port_slot_free;
    logic [PORTS-1:0]                port_answer_due;
    logic [PORTS-1:0]                answer_valid;
    xlate_resp_t [PORTS-1:0]         answer;
    logic [PORTS-1:0][ENCLAVE_W-1:0] answer_enclave;
    logic [PORTS-1:0]                answer_log_valid;
    log_record_t [PORTS-1:0]         answer_log;
    logic [CHANNELS-1:0]             l2_req_valid;
    l2_req_t [CHANNELS-1:0]          l2_req;
    logic [PROBES-1:0]               probe_load;
    logic [PROBES-1:0][VPN_W-1:0]    probe_vpn;
    xlate_ctx_t [PROBES-1:0]         probe_ctx;
    logic [WRITES-1:0]               write_load;
    logic [WRITES-1:0]               write_valid;
    tlb_entry_t [WRITES-1:0]         write_entry;
    logic [WRITES-1:0][PROBES-1:0]   write_source;
    logic                            walk_held;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  pgo_l1_miss #(
      .SLOTS   (SLOTS),
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .WRITES  (WRITES),
      .IS_DTLB (IS_DTLB)
  ) u_gold (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_req_i         (alloc_req_i),
      .alloc_ctx_i         (alloc_ctx_i),
      .alloc_force_walk_i  (alloc_force_walk_i),
      .alloc_out_of_range_i(alloc_out_of_range_i),
      .port_accept_i       (port_accept_i),
      .port_slot_free_o    (gold.port_slot_free),
      .port_answer_due_o   (gold.port_answer_due),
      .answer_valid_o      (gold.answer_valid),
      .answer_o            (gold.answer),
      .answer_enclave_o    (gold.answer_enclave),
      .answer_log_valid_o  (gold.answer_log_valid),
      .answer_log_o        (gold.answer_log),
      .l2_req_valid_o      (gold.l2_req_valid),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_o            (gold.l2_req),
      .l2_lookup_valid_i   (l2_lookup_valid_i),
      .l2_lookup_resp_i    (l2_lookup_resp_i),
      .l2_walk_valid_i     (l2_walk_valid_i),
      .l2_walk_resp_i      (l2_walk_resp_i),
      .l2_queue_freed_i    (l2_queue_freed_i),
      .bump_valid_i        (bump_valid_i),
      .inval_taken_i       (inval_taken_i),
      .inval_i             (inval_i),
      .walk_held_o         (gold.walk_held),
      .probe_load_o        (gold.probe_load),
      .probe_vpn_o         (gold.probe_vpn),
      .probe_ctx_o         (gold.probe_ctx),
      .write_load_o        (gold.write_load),
      .write_valid_o       (gold.write_valid),
      .write_entry_o       (gold.write_entry),
      .write_source_o      (gold.write_source)
  );

  pgo_l1_miss_mutant #(
      .SLOTS   (SLOTS),
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .WRITES  (WRITES),
      .IS_DTLB (IS_DTLB)
  ) u_mutant (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_req_i         (alloc_req_i),
      .alloc_ctx_i         (alloc_ctx_i),
      .alloc_force_walk_i  (alloc_force_walk_i),
      .alloc_out_of_range_i(alloc_out_of_range_i),
      .port_accept_i       (port_accept_i),
      .port_slot_free_o    (mutant.port_slot_free),
      .port_answer_due_o   (mutant.port_answer_due),
      .answer_valid_o      (mutant.answer_valid),
      .answer_o            (mutant.answer),
      .answer_enclave_o    (mutant.answer_enclave),
      .answer_log_valid_o  (mutant.answer_log_valid),
      .answer_log_o        (mutant.answer_log),
      .l2_req_valid_o      (mutant.l2_req_valid),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_o            (mutant.l2_req),
      .l2_lookup_valid_i   (l2_lookup_valid_i),
      .l2_lookup_resp_i    (l2_lookup_resp_i),
      .l2_walk_valid_i     (l2_walk_valid_i),
      .l2_walk_resp_i      (l2_walk_resp_i),
      .l2_queue_freed_i    (l2_queue_freed_i),
      .bump_valid_i        (bump_valid_i),
      .inval_taken_i       (inval_taken_i),
      .inval_i             (inval_i),
      .walk_held_o         (mutant.walk_held),
      .probe_load_o        (mutant.probe_load),
      .probe_vpn_o         (mutant.probe_vpn),
      .probe_ctx_o         (mutant.probe_ctx),
      .write_load_o        (mutant.write_load),
      .write_valid_o       (mutant.write_valid),
      .write_entry_o       (mutant.write_entry),
      .write_source_o      (mutant.write_source)
  );

  // Grants of the last cycle, as the L2 saw them
  logic [CHANNELS-1:0]                granted_q;
  logic [CHANNELS-1:0][L1_SLOT_W-1:0] granted_slot_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < CHANNELS; k++) begin
      granted_q[k]      <= rst_ni && gold.l2_req_valid[k] && l2_req_ready_i[k];
      granted_slot_q[k] <= gold.l2_req[k].slot;
    end
  end

  // L2 behaviour
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic from_grant;

    always_comb begin
      from_grant = 1'b0;
      for (int k = 0; k < CHANNELS; k++) begin
        if (granted_q[k] && (granted_slot_q[k] == l2_lookup_resp_i[lane].slot)) begin
          from_grant = 1'b1;
        end
      end
    end

    if (MUTANT == 2) begin : g_status
      always_comb begin
        if (l2_lookup_valid_i[lane]) begin
          status_known : assume (l2_lookup_resp_i[lane].status != l2_status_e'(2'd3));
        end
      end
    end

    if (MUTANT == 5) begin : g_grant
      always_comb begin
        if (started_q && l2_lookup_valid_i[lane] && (l2_lookup_resp_i[lane].dtlb == IS_DTLB)) begin
          answers_grant : assume (from_grant);
        end
      end
    end
  end

  // Registers without a reset start equal
  always_comb begin
    if (!started_q) begin
      start_slots :
      assume ((u_gold.u_slots.req_q == u_mutant.u_slots.req_q)
          && (u_gold.u_slots.ctx_q == u_mutant.u_slots.ctx_q)
          && (u_gold.u_slots.result_q == u_mutant.u_slots.result_q));
      start_fill :
      assume ((u_gold.u_fill.pending_vpn_q == u_mutant.u_fill.pending_vpn_q)
          && (u_gold.u_fill.pending_ctx_q == u_mutant.u_fill.pending_ctx_q)
          && (u_gold.u_fill.pending_entry_q == u_mutant.u_fill.pending_entry_q));
    end
  end

  // Outputs and state
  logic slots_equal;
  logic sent_related;
  logic fill_equal;

  assign slots_equal = (u_gold.u_slots.state_q == u_mutant.u_slots.state_q)
      && (u_gold.u_slots.force_walk_q == u_mutant.u_slots.force_walk_q)
      && (u_gold.u_slots.walked_q == u_mutant.u_slots.walked_q)
      && (u_gold.u_slots.turn_q == u_mutant.u_slots.turn_q)
      && (u_gold.u_slots.port_q == u_mutant.u_slots.port_q)
      && (u_gold.u_slots.out_of_range_q == u_mutant.u_slots.out_of_range_q)
      && (u_gold.u_slots.leader_q == u_mutant.u_slots.leader_q)
      && (u_gold.u_slots.older_q == u_mutant.u_slots.older_q)
      && (u_gold.u_slots.req_q == u_mutant.u_slots.req_q)
      && (u_gold.u_slots.ctx_q == u_mutant.u_slots.ctx_q)
      && (u_gold.u_slots.result_q == u_mutant.u_slots.result_q)
      && (u_gold.u_slots.hold_q == u_mutant.u_slots.hold_q)
      && (u_gold.u_slots.hold_slot_q == u_mutant.u_slots.hold_slot_q)
      && (u_gold.u_slots.upper_q == u_mutant.u_slots.upper_q);

  // m05 sets the sent flag of a refused request as well, which is exactly the hold flag
  assign sent_related = (MUTANT == 5)
      ? (u_mutant.u_slots.sent_valid_o == (u_gold.u_slots.sent_valid_o | u_gold.u_slots.hold_q))
      : (u_mutant.u_slots.sent_valid_o == u_gold.u_slots.sent_valid_o);

  assign fill_equal = (u_gold.u_fill.pending_q == u_mutant.u_fill.pending_q)
      && (u_gold.u_fill.pending_vpn_q == u_mutant.u_fill.pending_vpn_q)
      && (u_gold.u_fill.pending_ctx_q == u_mutant.u_fill.pending_ctx_q)
      && (u_gold.u_fill.pending_entry_q == u_mutant.u_fill.pending_entry_q);

  always_comb begin
    outputs_equal : assert (gold == mutant);
    state_equal : assert (slots_equal && sent_related && fill_equal);
  end

  // The refused slot of one channel is never the slot that another channel was granted,
  // because the channels of a cycle always show distinct slots
  if (MUTANT == 5) begin : g_channels
    for (genvar k = 0; k < CHANNELS; k++) begin : g_held
      for (genvar c = 0; c < CHANNELS; c++) begin : g_other
        if (c != k) begin : g_pair
          always_comb begin
            if (started_q && u_gold.u_slots.hold_q[k]) begin
              held_not_granted :
              assert (!granted_q[c]
                  || (granted_slot_q[c] != L1_SLOT_W'(u_gold.u_slots.hold_slot_q[k])));
              held_apart :
              assert (!u_gold.u_slots.hold_q[c]
                  || (u_gold.u_slots.hold_slot_q[c] != u_gold.u_slots.hold_slot_q[k]));
            end
          end
        end
      end
    end
  end

endmodule
