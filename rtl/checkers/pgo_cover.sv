// Cover points of the test plan, bound into every pgo_top

module pgo_cover
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    // L1 misses and answers
    input logic         [         2:0] tlb_l2_req_valid,
    input logic         [         1:0] l2_tlb_lookup_valid,
    input logic                        l1_answer_valid,
    // Miss queue and sweep
    input logic                        missq_full,
    input logic         [         1:0] missq_miss_valid,
    input l2_status_e   [         1:0] missq_miss_status,
    input logic                        sweep_pending,
    // L2 fills
    input logic         [         1:0] l2_fill_state,
    input logic                        l2_fill_grant,
    input logic                        l2_bump_valid,
    input logic                        l2_inval_taken,
    // Epochs
    input logic                        epoch_bump_valid,
    input logic                        sdn_epoch_bump_valid,
    input logic                        wrap_wait,
    // Walkers
    input logic                        completion_restart,
    // Ring
    input logic         [         1:0] announce_state,
    input logic                        command_crossing,
    // Fences
    input logic                        core_fence_valid_i,
    input logic                        core_fence_ready_o,
    input fence_kind_e                 core_fence_kind,
    input logic                        fence_draining,
    input logic                        sdn_inval_valid,
    input logic                        sdn_inval_g_stage,
    input logic                        l2_sdn_inval_ready
);

  // Values of the ring node's announcement state
  localparam logic [1:0] ANNOUNCE_SEND = 2'd0;
  localparam logic [1:0] ANNOUNCE_OUT = 2'd1;

  // Values of the L2's SRAM fill state: idle, or a picked fill waiting for its read or its
  // write port
  localparam logic [1:0] FILL_IDLE = 2'd0;
  localparam logic [1:0] FILL_READ = 2'd1;
  localparam logic [1:0] FILL_WRITE = 2'd3;

  logic       l2_fill_denied;
  logic       l2_fill_refused;
  logic       fill_refused_q;
  logic [1:0] announce_state_q;
  logic       gvma_q;
  logic       fence_taken;
  logic       missq_refused;

  assign fence_taken = core_fence_valid_i && core_fence_ready_o;
  assign missq_refused = (missq_miss_valid[0] && (missq_miss_status[0] == L2_REFUSED))
                         || (missq_miss_valid[1] && (missq_miss_status[1] == L2_REFUSED));

  // SRAM fill waiting for a port
  assign l2_fill_denied = ((l2_fill_state == FILL_READ) || (l2_fill_state == FILL_WRITE))
                          && !l2_fill_grant;
  assign l2_fill_refused = (l2_fill_state != FILL_IDLE) && (fill_refused_q || l2_fill_denied);

  // A picked fill is taken as refused once a cycle gave it no port, until it is written or
  // dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_refused_q <= 1'b0;
    end else if (l2_fill_state == FILL_IDLE) begin
      fill_refused_q <= 1'b0;
    end else if (l2_fill_denied) begin
      fill_refused_q <= 1'b1;
    end
  end

  // The draining fence is the one whose invalidation the L2 took last.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announce_state_q <= ANNOUNCE_SEND;
      gvma_q           <= 1'b0;
    end else begin
      announce_state_q <= announce_state;
      if (sdn_inval_valid && l2_sdn_inval_ready) begin
        gvma_q <= sdn_inval_g_stage;
      end
    end
  end

  // L1 misses and the miss queue
  cover_three_ports_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tlb_l2_req_valid == 3'b111);

  cover_miss_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) missq_full);

  cover_miss_refused_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) missq_refused);

  // L2 sweep
  cover_sweep_in_progress :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_pending);

  cover_lookup_during_sweep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_pending && (l2_tlb_lookup_valid != '0));

  // Fills refused a port when a bump or an invalidation drops them
  cover_bump_drops_waiting_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l2_bump_valid && l2_fill_refused);

  cover_inval_drops_waiting_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l2_inval_taken && l2_fill_refused);

  // Epoch bumps
  cover_bump_with_l2_answer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_bump_valid && (l2_tlb_lookup_valid != '0));

  cover_bump_with_l1_answer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_bump_valid && l1_answer_valid);

  cover_epoch_wrap_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sdn_epoch_bump_valid && wrap_wait);

  // Stale walks
  // The walkers are reached by name from the bound pgo_top, one per walker of the build,
  // because a bind's port list cannot follow WALKERS.
  logic [WALKERS-1:0] walker_restart;

  for (genvar walker = 0; walker < WALKERS; walker++) begin : gen_walker_restart
    assign walker_restart[walker] = (u_ptw.gen_walker[walker].u_walker.state_q != 4'd0)
                                 && (u_ptw.gen_walker[walker].u_walker.state_d == 4'd1);
  end

  cover_stale_walk_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) walker_restart != '0);

  cover_stale_completion_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) completion_restart);

  // Shootdown ring
  cover_announcement_resend :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (announce_state_q == ANNOUNCE_OUT) && (announce_state == ANNOUNCE_SEND));

  cover_crossing_shootdowns :
  cover property (@(posedge clk_i) disable iff (!rst_ni) command_crossing);

  cover_crossing_during_gvma_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) command_crossing && fence_draining && gvma_q);

  // Fence kinds
  cover_fence_sfence_vma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_SFENCE_VMA));

  cover_fence_hfence_vvma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_HFENCE_VVMA));

  cover_fence_hfence_gvma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_HFENCE_GVMA));

  cover_fence_sinval_vma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_SINVAL_VMA));

  cover_fence_hinval_vvma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_HINVAL_VVMA));

  cover_fence_hinval_gvma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_HINVAL_GVMA));

  cover_fence_w_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_W_INVAL));

  cover_fence_inval_ir :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fence_taken && (core_fence_kind == FENCE_INVAL_IR));

endmodule

// A walker restarts when it returns to WALK_START (1) from any state but idle, which it does
// only on a stale walk.
bind pgo_top pgo_cover u_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tlb_l2_req_valid    (tlb_l2_req_valid),
    .l2_tlb_lookup_valid (l2_tlb_lookup_valid),
    .l1_answer_valid     (core_fetch_resp_valid_o || core_load_resp_valid_o || core_store_resp_valid_o),
    .missq_full          (u_l2tlb.u_answer.u_missq.free == '0),
    .missq_miss_valid    (u_l2tlb.u_answer.u_missq.miss_valid_i),
    .missq_miss_status   (u_l2tlb.u_answer.u_missq.miss_status_o),
    .sweep_pending       (u_l2tlb.u_sram.u_sweep.step_valid_o[0]),
    .l2_fill_state       (u_l2tlb.u_sram.fill_state_q),
    .l2_fill_grant       (u_l2tlb.u_sram.fill_grant),
    .l2_bump_valid       (u_l2tlb.epoch_bump_valid_i),
    .l2_inval_taken      (u_l2tlb.sdn_inval_valid_i && u_l2tlb.l2_sdn_inval_ready_o),
    .epoch_bump_valid    (epoch_bump_valid),
    .sdn_epoch_bump_valid(sdn_epoch_bump_valid),
    .wrap_wait           (u_epoch.park_from_port),
    .completion_restart  (u_ptw.slot_restart_grant != '0),
    .announce_state      (u_sdn.u_ring.announce_q),
    .command_crossing    (u_sdn.u_ring.command_in && u_sdn.u_ring.busy_q && u_sdn.u_ring.scope_all_q),
    .core_fence_valid_i  (core_fence_valid_i),
    .core_fence_ready_o  (core_fence_ready_o),
    .core_fence_kind     (core_fence_req_i.kind),
    .fence_draining      (u_sdn.u_fence.state_q),
    .sdn_inval_valid     (sdn_inval_valid),
    .sdn_inval_g_stage   (sdn_inval.g_stage),
    .l2_sdn_inval_ready  (l2_sdn_inval_ready)
);
