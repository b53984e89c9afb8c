// Nested page-table walkers with their walk caches and completion slots
//
// Four walkers take walks from the miss queue, or again from a completion slot whose result went
// stale, and hand each finished walk to the completion slot of its miss-queue index. Walkers and
// slots share the walk caches, the ownership checker, the read port and the response port through
// round-robin arbiters. Read and ownership tags name the requester: walkers 0 to 3, slots 4 to 11.
// Ownership checks leave through a two-entry buffer, and results leave from the slots' registers.

module pgo_ptw
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walks from the miss queue
    input  logic       l2_ptw_walk_valid_i,
    output logic       ptw_l2_walk_ready_o,
    input  walk_req_t  l2_ptw_walk_req_i,
    output logic       ptw_l2_walk_valid_o,
    output walk_resp_t ptw_l2_walk_resp_o,

    // Ownership checks
    output logic      ptw_own_req_valid_o,
    input  logic      own_ptw_req_ready_i,
    output own_req_t  ptw_own_req_o,
    input  logic      own_ptw_resp_valid_i,
    input  own_resp_t own_ptw_resp_i,

    // PTE reads
    output logic       ptw_axi_read_valid_o,
    input  logic       axi_ptw_read_ready_i,
    output read_req_t  ptw_axi_read_o,
    input  logic       axi_ptw_resp_valid_i,
    input  read_resp_t axi_ptw_resp_i,

    // Bumps and invalidations
    input logic   epoch_bump_valid_i,
    input bump_t  epoch_bump_i,
    input logic   sdn_inval_valid_i,
    input inval_t sdn_inval_i,
    input logic   l2_sdn_inval_ready_i,

    // Checked results not yet handed to the miss queue
    output logic ptw_epoch_busy_o
);

  // Placeholder until the bump wait is built
  assign ptw_epoch_busy_o = 1'b0;

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OWN_W = $clog2(OWN_REQUESTERS);

  logic inval_taken;
  logic stale;
  logic active_q;

  assign inval_taken = sdn_inval_valid_i && l2_sdn_inval_ready_i;
  assign stale       = epoch_bump_valid_i || inval_taken;

  // Ready stays low in reset and in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Walker and slot signals
  logic          [       WALKERS-1:0] walker_start_valid;
  walk_req_t                          walker_start_req;
  logic          [       WALKERS-1:0] walker_idle;
  logic          [       WALKERS-1:0] walker_lookup_valid;
  pwc_lookup_t   [       WALKERS-1:0] walker_lookup;
  logic          [       WALKERS-1:0] walker_lookup_grant;
  logic          [       WALKERS-1:0] walker_lookup_resp_valid;
  logic          [       WALKERS-1:0] walker_s1_fill_valid;
  pwc_s1_entry_t [       WALKERS-1:0] walker_s1_fill;
  logic          [       WALKERS-1:0] walker_g_fill_valid;
  pwc_g_entry_t  [       WALKERS-1:0] walker_g_fill;
  logic          [       WALKERS-1:0] walker_read_valid;
  read_req_t     [       WALKERS-1:0] walker_read;
  logic          [       WALKERS-1:0] walker_read_grant;
  logic          [       WALKERS-1:0] walker_read_resp_valid;
  logic          [       WALKERS-1:0] walker_slot_valid;
  handover_t     [       WALKERS-1:0] walker_slot;

  logic          [OWN_REQUESTERS-1:0] own_valid;
  own_req_t      [OWN_REQUESTERS-1:0] own_req;
  logic          [OWN_REQUESTERS-1:0] own_grant;
  logic          [OWN_REQUESTERS-1:0] own_resp_valid;

  logic          [         SLOTS-1:0] slot_handover_valid;
  handover_t     [         SLOTS-1:0] slot_handover;
  logic          [         SLOTS-1:0] slot_restart_valid;
  walk_req_t     [         SLOTS-1:0] slot_restart_req;
  logic          [         SLOTS-1:0] slot_restart_grant;
  logic          [         SLOTS-1:0] slot_resp_valid;
  logic          [         SLOTS-1:0] slot_resp_grant;
  walk_result_t  [         SLOTS-1:0] slot_result;
  logic          [         SLOTS-1:0] slot_busy;

  logic                               pwc_resp_valid;
  pwc_resp_t                          pwc_resp;

  // Walk starts: restarts first, then the miss queue, one a cycle to the lowest idle walker
  logic                               walker_free;
  logic          [      WALKER_W-1:0] walker_pick;
  logic                               restart_any;
  logic          [        SLOT_W-1:0] restart_pick;
  logic                               start;

  always_comb begin
    walker_free = 1'b0;
    walker_pick = '0;
    for (int unsigned w = 0; w < WALKERS; w++) begin
      if (walker_idle[w] && !walker_free) begin
        walker_free = 1'b1;
        walker_pick = WALKER_W'(w);
      end
    end
    restart_any  = 1'b0;
    restart_pick = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_restart_valid[s] && !restart_any) begin
        restart_any  = 1'b1;
        restart_pick = SLOT_W'(s);
      end
    end
  end

  assign ptw_l2_walk_ready_o = active_q && walker_free && !restart_any;
  assign start               = walker_free && (restart_any || l2_ptw_walk_valid_i) && active_q;
  assign walker_start_req    = restart_any ? slot_restart_req[restart_pick] : l2_ptw_walk_req_i;

  always_comb begin
    walker_start_valid = '0;
    slot_restart_grant = '0;
    if (start) begin
      walker_start_valid[walker_pick] = 1'b1;
      if (restart_any) begin
        slot_restart_grant[restart_pick] = 1'b1;
      end
    end
  end

  // Walkers
  for (genvar w = 0; w < WALKERS; w++) begin : gen_walker
    pgo_ptw_walker #(
        .INDEX(w)
    ) u_walker (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .ptw_walker_start_valid_i  (walker_start_valid[w]),
        .ptw_walker_start_req_i    (walker_start_req),
        .walker_ptw_idle_o         (walker_idle[w]),
        .ptw_walker_stale_i        (stale),
        .walker_pwc_lookup_valid_o (walker_lookup_valid[w]),
        .walker_pwc_lookup_o       (walker_lookup[w]),
        .pwc_walker_lookup_grant_i (walker_lookup_grant[w]),
        .pwc_walker_resp_valid_i   (walker_lookup_resp_valid[w]),
        .pwc_walker_resp_i         (pwc_resp),
        .walker_pwc_s1_fill_valid_o(walker_s1_fill_valid[w]),
        .walker_pwc_s1_fill_o      (walker_s1_fill[w]),
        .walker_pwc_g_fill_valid_o (walker_g_fill_valid[w]),
        .walker_pwc_g_fill_o       (walker_g_fill[w]),
        .walker_own_req_valid_o    (own_valid[w]),
        .walker_own_req_o          (own_req[w]),
        .own_walker_req_grant_i    (own_grant[w]),
        .own_walker_resp_valid_i   (own_resp_valid[w]),
        .own_walker_resp_i         (own_ptw_resp_i),
        .walker_read_valid_o       (walker_read_valid[w]),
        .walker_read_o             (walker_read[w]),
        .read_walker_grant_i       (walker_read_grant[w]),
        .read_walker_resp_valid_i  (walker_read_resp_valid[w]),
        .read_walker_resp_i        (axi_ptw_resp_i),
        .walker_slot_valid_o       (walker_slot_valid[w]),
        .walker_slot_o             (walker_slot[w])
    );

    assign walker_lookup_resp_valid[w] = pwc_resp_valid && (pwc_resp.walker == WALKER_W'(w));
    assign walker_read_resp_valid[w]   = axi_ptw_resp_valid_i
                                      && (axi_ptw_resp_i.tag == READ_TAG_W'(w));
  end

  // Walk cache lookups
  logic                lookup_valid;
  logic [WALKER_W-1:0] lookup_index;

  pgo_ptw_arb #(
      .REQUESTERS(WALKERS)
  ) u_lookup_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (walker_lookup_valid),
      .ready_i(1'b1),
      .valid_o(lookup_valid),
      .grant_o(walker_lookup_grant),
      .index_o(lookup_index)
  );

  // Fills: at most one walker decodes a read answer or takes a table check answer in a cycle
  logic          s1_fill_valid;
  pwc_s1_entry_t s1_fill;
  logic          g_fill_valid;
  pwc_g_entry_t  g_fill;

  always_comb begin
    s1_fill = '0;
    g_fill  = '0;
    for (int unsigned w = 0; w < WALKERS; w++) begin
      if (walker_s1_fill_valid[w]) begin
        s1_fill = walker_s1_fill[w];
      end
      if (walker_g_fill_valid[w]) begin
        g_fill = walker_g_fill[w];
      end
    end
  end

  assign s1_fill_valid = (|walker_s1_fill_valid) && !stale;
  assign g_fill_valid  = (|walker_g_fill_valid) && !stale;

  pgo_pwc u_pwc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ptw_pwc_lookup_valid_i (lookup_valid),
      .ptw_pwc_lookup_i       (walker_lookup[lookup_index]),
      .pwc_ptw_resp_valid_o   (pwc_resp_valid),
      .pwc_ptw_resp_o         (pwc_resp),
      .ptw_pwc_s1_fill_valid_i(s1_fill_valid),
      .ptw_pwc_s1_fill_i      (s1_fill),
      .ptw_pwc_g_fill_valid_i (g_fill_valid),
      .ptw_pwc_g_fill_i       (g_fill),
      .epoch_bump_valid_i     (epoch_bump_valid_i),
      .sdn_inval_taken_i      (inval_taken),
      .sdn_inval_i            (sdn_inval_i)
  );

  // Ownership checks
  logic     [         OWN_W-1:0] own_index;
  logic     [OWN_REQUESTERS-1:0] own_grant_raw;
  logic                          own_pick_valid;
  logic                          own_push;
  logic                          own_pop;
  logic     [               1:0] own_count_q;
  logic                          own_head_q;
  logic                          own_tail_q;
  own_req_t [               1:0] own_buffer_q;

  pgo_ptw_arb #(
      .REQUESTERS(OWN_REQUESTERS)
  ) u_own_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (own_valid),
      .ready_i(own_count_q != 2'd2),
      .valid_o(own_pick_valid),
      .grant_o(own_grant_raw),
      .index_o(own_index)
  );

  // The request array is padded to a power of two so that the select cannot run past its end
  own_req_t [(1 << OWN_W)-1:0] own_req_padded;

  always_comb begin
    own_req_padded = '0;
    for (int unsigned r = 0; r < OWN_REQUESTERS; r++) begin
      own_req_padded[r] = own_req[r];
    end
  end

  // A request is granted when it enters the buffer, so the port's ready reaches no requester
  assign own_push  = own_pick_valid && (own_count_q != 2'd2);
  assign own_pop   = ptw_own_req_valid_o && own_ptw_req_ready_i;
  assign own_grant = own_grant_raw & {OWN_REQUESTERS{own_push}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_count_q <= '0;
      own_head_q  <= 1'b0;
      own_tail_q  <= 1'b0;
    end else begin
      own_count_q <= own_count_q + 2'(own_push) - 2'(own_pop);
      if (own_push) begin
        own_tail_q <= !own_tail_q;
      end
      if (own_pop) begin
        own_head_q <= !own_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_push) begin
      own_buffer_q[own_tail_q] <= own_req_padded[own_index];
    end
  end

  assign ptw_own_req_valid_o = own_count_q != '0;
  assign ptw_own_req_o       = own_buffer_q[own_head_q];

  always_comb begin
    own_resp_valid = '0;
    if (own_ptw_resp_valid_i && (own_ptw_resp_i.tag < READ_TAG_W'(OWN_REQUESTERS))) begin
      own_resp_valid[own_ptw_resp_i.tag] = 1'b1;
    end
  end

  // PTE reads
  logic [WALKER_W-1:0] read_index;
  logic [ WALKERS-1:0] read_grant_raw;

  pgo_ptw_arb #(
      .REQUESTERS(WALKERS)
  ) u_read_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (walker_read_valid),
      .ready_i(axi_ptw_read_ready_i),
      .valid_o(ptw_axi_read_valid_o),
      .grant_o(read_grant_raw),
      .index_o(read_index)
  );

  assign walker_read_grant = read_grant_raw & {WALKERS{axi_ptw_read_ready_i}};
  assign ptw_axi_read_o    = walker_read[read_index];

  // Completion slots
  always_comb begin
    slot_handover_valid = '0;
    slot_handover       = '0;
    for (int unsigned w = 0; w < WALKERS; w++) begin
      if (walker_slot_valid[w]) begin
        slot_handover_valid[walker_slot[w].req.index] = 1'b1;
        slot_handover[walker_slot[w].req.index]       = walker_slot[w];
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    pgo_ptw_complete #(
        .INDEX(s)
    ) u_slot (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .walker_slot_valid_i     (slot_handover_valid[s]),
        .walker_slot_i           (slot_handover[s]),
        .ptw_slot_stale_i        (stale),
        .slot_own_req_valid_o    (own_valid[WALKERS+s]),
        .slot_own_req_o          (own_req[WALKERS+s]),
        .own_slot_req_grant_i    (own_grant[WALKERS+s]),
        .own_slot_resp_valid_i   (own_resp_valid[WALKERS+s]),
        .own_slot_resp_i         (own_ptw_resp_i),
        .slot_restart_valid_o    (slot_restart_valid[s]),
        .slot_restart_req_o      (slot_restart_req[s]),
        .ptw_slot_restart_grant_i(slot_restart_grant[s]),
        .slot_resp_valid_o       (slot_resp_valid[s]),
        .ptw_slot_resp_grant_i   (slot_resp_grant[s]),
        .slot_result_o           (slot_result[s]),
        .slot_busy_o             (slot_busy[s])
    );
  end

  // Responses, never in a cycle that makes results stale
  logic              resp_any;
  logic [SLOT_W-1:0] resp_index;
  logic [ SLOTS-1:0] resp_grant_raw;

  pgo_ptw_arb #(
      .REQUESTERS(SLOTS)
  ) u_resp_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (slot_resp_valid),
      .ready_i(!stale),
      .valid_o(resp_any),
      .grant_o(resp_grant_raw),
      .index_o(resp_index)
  );

  assign slot_resp_grant           = resp_grant_raw & {SLOTS{!stale}};
  assign ptw_l2_walk_valid_o       = resp_any && !stale;
  assign ptw_l2_walk_resp_o.index  = resp_index;
  assign ptw_l2_walk_resp_o.result = slot_result[resp_index];

  logic unused_bump;

  assign unused_bump = ^{epoch_bump_i, slot_busy};

endmodule
