// Assertions on the walkers: walks, reads and checks each taken and answered exactly once, and
// stale walks and completions installing nothing

module pgo_ptw_checker
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       l2_ptw_walk_valid_i,
    input logic       ptw_l2_walk_ready_o,
    input walk_req_t  l2_ptw_walk_req_i,
    input logic       ptw_l2_walk_valid_o,
    input walk_resp_t ptw_l2_walk_resp_o,
    input logic       ptw_own_req_valid_o,
    input logic       own_ptw_req_ready_i,
    input own_req_t   ptw_own_req_o,
    input logic       own_ptw_resp_valid_i,
    input own_resp_t  own_ptw_resp_i,
    input logic       ptw_axi_read_valid_o,
    input logic       axi_ptw_read_ready_i,
    input read_req_t  ptw_axi_read_o,
    input logic       axi_ptw_resp_valid_i,
    input read_resp_t axi_ptw_resp_i,
    input logic       resp_hold,
    input logic       ptw_epoch_busy_o,

    // Internal state
    input logic        [WALKERS-1:0] walker_idle,
    input logic        [WALKERS-1:0] walker_start_valid,
    input logic        [WALKERS-1:0] walker_slot_valid,
    input handover_t   [WALKERS-1:0] walker_slot,
    input logic        [WALKERS-1:0] walker_s1_fill_valid,
    input logic        [WALKERS-1:0] walker_g_fill_valid,
    input logic        [WALKERS-1:0] walker_lookup_grant,
    input pwc_lookup_t [WALKERS-1:0] walker_lookup,
    input logic                      pwc_resp_valid,
    input pwc_resp_t                 pwc_resp,
    input logic        [  SLOTS-1:0] slot_busy,
    input logic        [  SLOTS-1:0] slot_ready,
    input logic        [  SLOTS-1:0] slot_resp_grant,
    input logic        [  SLOTS-1:0] slot_restart_grant,
    input logic        [WALKERS-1:0] walker_stale_seen,
    input logic        [  SLOTS-1:0] slot_restart_valid,
    input logic        [WALKERS-1:0] own_resp_valid_walker,
    input logic        [  SLOTS-1:0] slot_stale,
    input logic        [  SLOTS-1:0] slot_stale_q,
    input logic                      own_push,
    input logic                      own_pop,
    input logic        [        1:0] own_count_q
);

  localparam int unsigned TAGS = 1 << READ_TAG_W;
  localparam int unsigned WALKING_W = $clog2(WALKERS + 1) + 1;

  logic walk_fire;
  logic own_fire;
  logic read_fire;

  assign walk_fire = l2_ptw_walk_valid_i && ptw_l2_walk_ready_o;
  assign own_fire  = ptw_own_req_valid_o && own_ptw_req_ready_i;
  assign read_fire = ptw_axi_read_valid_o && axi_ptw_read_ready_i;

  // Walks, checks and reads open at the ports
  logic       [MISS_QUEUE_DEPTH-1:0]            walk_open_q;
  logic       [            TAGS-1:0]            own_open_q;
  logic       [            TAGS-1:0]            read_open_q;
  own_check_e [            TAGS-1:0]            own_kind_q;
  logic       [            TAGS-1:0][PPN_W-1:0] own_ppn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_open_q <= '0;
      own_open_q  <= '0;
      read_open_q <= '0;
      own_kind_q  <= '0;
      own_ppn_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < MISS_QUEUE_DEPTH; i++) begin
        if (walk_fire && (l2_ptw_walk_req_i.index == MQ_INDEX_W'(i))) begin
          walk_open_q[i] <= 1'b1;
        end else if (ptw_l2_walk_valid_o && (ptw_l2_walk_resp_o.index == MQ_INDEX_W'(i))) begin
          walk_open_q[i] <= 1'b0;
        end
      end
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (own_fire && (ptw_own_req_o.tag == READ_TAG_W'(t))) begin
          own_open_q[t] <= 1'b1;
          own_kind_q[t] <= ptw_own_req_o.kind;
          own_ppn_q[t]  <= ptw_own_req_o.ppn;
        end else if (own_ptw_resp_valid_i && (own_ptw_resp_i.tag == READ_TAG_W'(t))) begin
          own_open_q[t] <= 1'b0;
        end
        if (read_fire && (ptw_axi_read_o.tag == READ_TAG_W'(t))) begin
          read_open_q[t] <= 1'b1;
        end else if (axi_ptw_resp_valid_i && (axi_ptw_resp_i.tag == READ_TAG_W'(t))) begin
          read_open_q[t] <= 1'b0;
        end
      end
    end
  end

  // Each walk is taken once and answered once
  walk_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_fire |-> !walk_open_q[l2_ptw_walk_req_i.index]);

  walk_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_l2_walk_valid_o |-> walk_open_q[ptw_l2_walk_resp_o.index]);

  walk_answer_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_l2_walk_valid_o |-> slot_busy[ptw_l2_walk_resp_o.index]);

  no_answer_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_hold |-> !ptw_l2_walk_valid_o);

  // Requests reach the walkers in range for their mode; the L1 answers the others. The request
  // holds address bits 49:12 only, so the bits above are taken as the sign for a stage-1 mode and
  // as zero otherwise, which checks every visible bit.
  function automatic logic walk_in_range(logic [VPN_W-1:0] vpn, xlate_ctx_t ctx);
    logic [VA_W-1:0] vaddr;
    logic            upper;
    upper = (ctx.s1_mode != S1_BARE) && vpn[VPN_W-1];
    vaddr = {{(VA_W - VPN_W - OFFSET_W) {upper}}, vpn, {OFFSET_W{1'b0}}};
    return vaddr_in_range(vaddr, ctx);
  endfunction

  walk_in_range_for_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_fire |-> walk_in_range(
      l2_ptw_walk_req_i.vpn, l2_ptw_walk_req_i.ctx
  ));

  // A leaf reached both leaves, and a bare stage counts as reached
  leaf_result_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_l2_walk_valid_o && (ptw_l2_walk_resp_o.result.status == WALK_LEAF)
    |-> ptw_l2_walk_resp_o.result.s1_leaf && ptw_l2_walk_resp_o.result.g_leaf);

  bare_stage_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_l2_walk_valid_o |-> (!ptw_l2_walk_resp_o.result.entry.s1_bare
                             || ptw_l2_walk_resp_o.result.s1_leaf)
                            && (!ptw_l2_walk_resp_o.result.entry.g_bare
                                || ptw_l2_walk_resp_o.result.g_leaf));

  // Ownership request buffer
  own_buffer_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_count_q <= 2'd2);

  own_push_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_push |-> own_count_q != 2'd2);

  own_pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_pop |-> own_count_q != 2'd0);

  // Each check and read answer matches one request in flight
  own_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_fire |-> !own_open_q[ptw_own_req_o.tag]);

  own_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_ptw_resp_valid_i |-> own_open_q[own_ptw_resp_i.tag]);

  read_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fire |-> !read_open_q[ptw_axi_read_o.tag]);

  read_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ptw_resp_valid_i |-> read_open_q[axi_ptw_resp_i.tag]);

  read_tag_walker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_axi_read_valid_o |-> ptw_axi_read_o.tag < READ_TAG_W'(WALKERS));

  own_tag_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_own_req_valid_o |-> ptw_own_req_o.tag < READ_TAG_W'(OWN_REQUESTERS));

  // Requests hold still until taken
  own_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_own_req_valid_o && !own_ptw_req_ready_i |=> ptw_own_req_valid_o && $stable(
      ptw_own_req_o
  ));

  read_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_axi_read_valid_o && !axi_ptw_read_ready_i |=> ptw_axi_read_valid_o && $stable(
      ptw_axi_read_o
  ));

  // A walker reads only a page that its last check passed or that the stage-1 cache gave it
  logic         [WALKERS-1:0]            cleared_q;
  logic         [WALKERS-1:0][PPN_W-1:0] cleared_ppn_q;
  lookup_kind_e [WALKERS-1:0]            lookup_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q     <= '0;
      cleared_ppn_q <= '0;
      lookup_kind_q <= '0;
    end else begin
      for (int unsigned w = 0; w < WALKERS; w++) begin
        if (walker_lookup_grant[w]) begin
          lookup_kind_q[w] <= walker_lookup[w].kind;
        end
        if (own_ptw_resp_valid_i && (own_ptw_resp_i.tag == READ_TAG_W'(w))) begin
          cleared_q[w] <= !own_ptw_resp_i.error && own_table_ok(
              own_ptw_resp_i.entry, own_kind_q[w], walker_slot[w].req.ctx.enclave
          ) && (own_kind_q[w] != CHECK_DATA);
          cleared_ppn_q[w] <= own_ppn_q[w];
        end else if (pwc_resp_valid && (pwc_resp.walker == WALKER_W'(w))
                     && (lookup_kind_q[w] == LOOKUP_S1) && pwc_resp.hit) begin
          cleared_q[w]     <= 1'b1;
          cleared_ppn_q[w] <= pwc_resp.table_ppn;
        end
      end
    end
  end

  read_after_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_fire |-> cleared_q[ptw_axi_read_o.tag[WALKER_W-1:0]]
                  && (cleared_ppn_q[ptw_axi_read_o.tag[WALKER_W-1:0]]
                      == ptw_axi_read_o.addr[PA_W-1:OFFSET_W]));

  // At most four walks in progress, each on an idle walker
  logic [WALKING_W-1:0] walking_q;
  logic [WALKING_W-1:0] started;
  logic [WALKING_W-1:0] handed;

  assign started = WALKING_W'($countones(walker_start_valid));
  assign handed  = WALKING_W'($countones(walker_slot_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= '0;
    end else begin
      walking_q <= walking_q + started - handed;
    end
  end

  walkers_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q <= WALKING_W'(WALKERS));

  walkers_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q == WALKING_W'($countones(
      ~walker_idle
  )));

  start_on_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (walker_start_valid & ~walker_idle) == '0);

  one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(walker_start_valid));

  restart_not_with_new_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|slot_restart_grant) |-> !walk_fire);

  // Walk cache fills, one of each kind a cycle
  one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      walker_s1_fill_valid
  ) && $onehot0(
      walker_g_fill_valid
  ));

  // A stale walk installs nothing: a handover marked stale goes back to be walked again, and
  // the walk cache drops its fills (see the walk cache checker)
  for (genvar w = 0; w < WALKERS; w++) begin : gen_walker_stale
    stale_handover_restarts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_slot_valid[w] && walker_stale_seen[w]
      |=> slot_restart_valid[$past(
        walker_slot[w].req.index
    )]);

    s1_fill_on_check_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_s1_fill_valid[w] |-> own_resp_valid_walker[w]);
  end

  // A covered completion leaves its result unanswered and walks again
  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_stale
    covered_slot_not_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_resp_grant[s] |-> !slot_stale[s] && !slot_stale_q[s]);

    covered_result_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_stale[s] && slot_ready[s] |=> !slot_ready[s]);

    stale_check_not_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_stale_q[s] |=> !slot_ready[s]);
  end

  // Busy covers every ready result, and the data check answer hands it on with no gap
  busy_while_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|slot_ready) |-> ptw_epoch_busy_o);

  busy_while_answering :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptw_l2_walk_valid_o |-> ptw_epoch_busy_o);

  logic                     check_to_slot;
  logic [$clog2(SLOTS)-1:0] check_slot;
  logic [   READ_TAG_W-1:0] check_offset;

  assign check_to_slot = own_ptw_resp_valid_i && (own_ptw_resp_i.tag >= READ_TAG_W'(WALKERS))
                      && (own_ptw_resp_i.tag < READ_TAG_W'(OWN_REQUESTERS));
  assign check_offset = own_ptw_resp_i.tag - READ_TAG_W'(WALKERS);
  assign check_slot = check_offset[$clog2(SLOTS)-1:0];

  busy_after_data_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_to_slot && !slot_stale[check_slot] && !slot_stale_q[check_slot] |=> ptw_epoch_busy_o);

  busy_falls_by_answer_or_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_epoch_busy_o && !ptw_l2_walk_valid_o && ((slot_stale & slot_ready) == '0)
    |=> ptw_epoch_busy_o);

  logic unused_fields;

  assign unused_fields = ^{check_offset, ptw_l2_walk_resp_o.result, walker_slot, axi_ptw_resp_i, l2_ptw_walk_req_i,
                           own_ptw_resp_i, pwc_resp};

endmodule

bind pgo_ptw pgo_ptw_checker u_ptw_checker (
    .*,
    .own_resp_valid_walker(own_resp_valid[WALKERS-1:0]),
    .slot_stale_q({
      gen_slot[7].u_slot.stale_q,
      gen_slot[6].u_slot.stale_q,
      gen_slot[5].u_slot.stale_q,
      gen_slot[4].u_slot.stale_q,
      gen_slot[3].u_slot.stale_q,
      gen_slot[2].u_slot.stale_q,
      gen_slot[1].u_slot.stale_q,
      gen_slot[0].u_slot.stale_q
    })
);
