// Second-level TLB. A lookup takes three cycles. In the address cycle up to two requests are
// granted from the channels, the SRAM ports read the sets of their probes and the oldest
// request of every channel is compared with the superpage array. In the compare cycle the SRAM
// side and the superpage array each register their outcome, and in the answer cycle the
// superpage outcome is taken ahead of the SRAM one, and a miss joins a walk, takes a
// miss-queue entry or is refused. The SRAM side, the superpage array and the answer stage are
// separate modules so that the layout can cut them apart at their registers.

module pgo_l2tlb
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Lookups from the L1s
    input  logic            [L2_CHANNELS-1:0] tlb_l2_req_valid_i,
    output logic            [L2_CHANNELS-1:0] l2_tlb_req_ready_o,
    input  l2_req_t         [L2_CHANNELS-1:0] tlb_l2_req_i,
    output logic            [   L2_LANES-1:0] l2_tlb_compare_valid_o,
    output l2_slot_t        [   L2_LANES-1:0] l2_tlb_compare_o,
    output logic            [   L2_LANES-1:0] l2_tlb_lookup_valid_o,
    output l2_lookup_resp_t [   L2_LANES-1:0] l2_tlb_lookup_resp_o,
    output logic                              l2_tlb_announce_valid_o,
    output l2_slots_t                         l2_tlb_announce_o,
    output logic                              l2_tlb_walk_valid_o,
    output l2_walk_resp_t                     l2_tlb_walk_resp_o,
    output logic                              l2_tlb_wake_valid_o,
    output l2_slot_t                          l2_tlb_wake_o,
    // Walkers
    output logic                              l2_ptw_walk_valid_o,
    input  logic                              ptw_l2_walk_ready_i,
    output walk_req_t                         l2_ptw_walk_req_o,
    input  logic                              ptw_l2_walk_valid_i,
    input  walk_resp_t                        ptw_l2_walk_resp_i,
    // Bumps and invalidations
    input  logic                              epoch_bump_valid_i,
    input  bump_t                             epoch_bump_i,
    input  logic                              sdn_inval_valid_i,
    input  inval_t                            sdn_inval_i,
    output logic                              l2_sdn_inval_ready_o,
    output logic                              l2_sdn_inval_busy_o,

    // Walk results not yet delivered to the L1 slots
    output logic l2_epoch_busy_o
);

  logic inval_ready;

  assign l2_sdn_inval_ready_o = inval_ready;

  // Submodule connections
  l2_req_t    [     L2_CHANNELS-1:0]                   head_req;
  logic       [        L2_LANES-1:0]                   lane_valid;
  l2_req_t    [        L2_LANES-1:0]                   lane_req;
  logic       [        L2_LANES-1:0]                   lane_stale;
  logic       [        L2_LANES-1:0][L2_CHANNEL_W-1:0] lane_channel;
  logic       [        L2_LANES-1:0]                   sram_hit;
  tlb_entry_t [        L2_LANES-1:0]                   sram_entry;
  logic       [        L2_LANES-1:0]                   super_hit;
  tlb_entry_t [        L2_LANES-1:0]                   super_entry;
  logic       [        L2_LANES-1:0]                   answer_valid;
  l2_slot_t   [        L2_LANES-1:0]                   answer_slot;
  l2_status_e [        L2_LANES-1:0]                   answer_status;
  logic       [MISS_QUEUE_DEPTH-1:0]                   fill_sram;
  logic       [MISS_QUEUE_DEPTH-1:0]                   fill_super;
  tlb_entry_t [MISS_QUEUE_DEPTH-1:0]                   fill_entry;
  logic       [MISS_QUEUE_DEPTH-1:0]                   sram_release;
  logic       [MISS_QUEUE_DEPTH-1:0]                   super_release;

  // SRAM side
  pgo_l2_sram u_sram (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tlb_l2_req_valid_i  (tlb_l2_req_valid_i),
      .l2_tlb_req_ready_o  (l2_tlb_req_ready_o),
      .tlb_l2_req_i        (tlb_l2_req_i),
      .head_req_o          (head_req),
      .lane_valid_o        (lane_valid),
      .lane_req_o          (lane_req),
      .lane_stale_o        (lane_stale),
      .lane_channel_o      (lane_channel),
      .hit_o               (sram_hit),
      .entry_o             (sram_entry),
      .fill_sram_i         (fill_sram),
      .fill_entry_i        (fill_entry),
      .fill_release_o      (sram_release),
      .epoch_bump_valid_i  (epoch_bump_valid_i),
      .epoch_bump_i        (epoch_bump_i),
      .sdn_inval_valid_i   (sdn_inval_valid_i),
      .sdn_inval_i         (sdn_inval_i),
      .l2_sdn_inval_ready_o(inval_ready),
      .l2_sdn_inval_busy_o (l2_sdn_inval_busy_o)
  );

  // Superpage array
  logic       [L2_CHANNELS-1:0][VPN_W-1:0] probe_vpn;
  xlate_ctx_t [L2_CHANNELS-1:0]            probe_ctx;
  logic       [   L2_LANES-1:0]            search_skip;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      probe_vpn[channel] = head_req[channel].vpn;
      probe_ctx[channel] = head_req[channel].ctx;
    end
    for (int lane = 0; lane < L2_LANES; lane++) begin
      search_skip[lane] = lane_req[lane].force_walk;
    end
  end

  pgo_l2_super u_super (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .probe_vpn_i      (probe_vpn),
      .probe_ctx_i      (probe_ctx),
      .search_valid_i   (lane_valid),
      .search_skip_i    (search_skip),
      .search_channel_i (lane_channel),
      .hit_o            (super_hit),
      .entry_o          (super_entry),
      .fill_super_i     (fill_super),
      .fill_entry_i     (fill_entry),
      .fill_release_o   (super_release),
      .bump_valid_i     (epoch_bump_valid_i),
      .bump_i           (epoch_bump_i),
      .sdn_inval_valid_i(sdn_inval_valid_i),
      .inval_ready_i    (inval_ready),
      .inval_i          (sdn_inval_i)
  );

  // Answer stage and miss queue
  pgo_l2_answer u_answer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lane_valid_i           (lane_valid),
      .lane_req_i             (lane_req),
      .lane_stale_i           (lane_stale),
      .super_hit_i            (super_hit),
      .sram_hit_i             (sram_hit),
      .answer_valid_o         (answer_valid),
      .answer_slot_o          (answer_slot),
      .answer_status_o        (answer_status),
      .l2_ptw_walk_valid_o    (l2_ptw_walk_valid_o),
      .ptw_l2_walk_ready_i    (ptw_l2_walk_ready_i),
      .l2_ptw_walk_req_o      (l2_ptw_walk_req_o),
      .ptw_l2_walk_valid_i    (ptw_l2_walk_valid_i),
      .ptw_l2_walk_resp_i     (ptw_l2_walk_resp_i),
      .l2_tlb_announce_valid_o(l2_tlb_announce_valid_o),
      .l2_tlb_announce_o      (l2_tlb_announce_o),
      .l2_tlb_walk_valid_o    (l2_tlb_walk_valid_o),
      .l2_tlb_walk_resp_o     (l2_tlb_walk_resp_o),
      .l2_tlb_wake_valid_o    (l2_tlb_wake_valid_o),
      .l2_tlb_wake_o          (l2_tlb_wake_o),
      .l2_epoch_busy_o        (l2_epoch_busy_o),
      .epoch_bump_valid_i     (epoch_bump_valid_i),
      .sdn_inval_valid_i      (sdn_inval_valid_i),
      .inval_ready_i          (inval_ready),
      .sdn_inval_i            (sdn_inval_i),
      .fill_sram_o            (fill_sram),
      .fill_super_o           (fill_super),
      .fill_entry_o           (fill_entry),
      .fill_release_i         (sram_release | super_release)
  );

  // Compare cycle to the L1s
  assign l2_tlb_compare_valid_o = lane_valid;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      l2_tlb_compare_o[lane].dtlb = lane_req[lane].dtlb;
      l2_tlb_compare_o[lane].slot = lane_req[lane].slot;
    end
  end

  // Answer cycle: the superpage outcome ahead of the SRAM one
  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      l2_tlb_lookup_valid_o[lane]       = answer_valid[lane];
      l2_tlb_lookup_resp_o[lane].dtlb   = answer_slot[lane].dtlb;
      l2_tlb_lookup_resp_o[lane].slot   = answer_slot[lane].slot;
      l2_tlb_lookup_resp_o[lane].status = answer_status[lane];
      l2_tlb_lookup_resp_o[lane].entry  = super_hit[lane] ? super_entry[lane] : sram_entry[lane];
    end
  end

endmodule
