// Proof harness for the L2 miss queue: every queued miss is answered exactly once
//
// Each L1 slot with a miss in the queue is tracked with its page. A delivered completion
// must name only such slots, and must name every one of them that had asked for the page
// of the completed walk by its announcement. Refused slots are tracked until their wake-up,
// which must name a refused slot. Contexts are held constant and pages are drawn from four
// values, so merges happen often.

module pgo_l2_missq_formal
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
#(
    localparam int unsigned PAGE_W = 2
) (
    input logic                                             clk_i,
    input logic       [        L2_LANES-1:0]                miss_valid_i,
    input logic       [        L2_LANES-1:0]                lookup_other_i,
    input logic       [        L2_LANES-1:0]                miss_dtlb_i,
    input logic       [        L2_LANES-1:0][L1_SLOT_W-1:0] miss_slot_i,
    input logic       [        L2_LANES-1:0][   PAGE_W-1:0] miss_page_i,
    input logic       [        L2_LANES-1:0]                miss_force_walk_i,
    input logic                                             ptw_l2_walk_ready_i,
    input logic                                             ptw_l2_walk_valid_i,
    input walk_resp_t                                       ptw_l2_walk_resp_i,
    input logic                                             stale_i,
    input logic       [MISS_QUEUE_DEPTH-1:0]                fill_release_i
);

  localparam int unsigned ITLB_SLOT_W = $clog2(ITLB_SLOTS);
  localparam int unsigned DTLB_SLOT_W = $clog2(PORT_DTLB_SLOTS);
  localparam int unsigned LIST_W = $clog2(L1_SLOTS + 1);

  // Requests of one context and four pages, built here so that the constant fields are
  // constants of the model rather than assumptions
  l2_req_t [L2_LANES-1:0] miss_req_i;

  always_comb begin
    miss_req_i = '0;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      miss_req_i[lane].dtlb       = miss_dtlb_i[lane];
      miss_req_i[lane].slot       = miss_slot_i[lane];
      miss_req_i[lane].vpn        = VPN_W'(miss_page_i[lane]);
      miss_req_i[lane].force_walk = miss_force_walk_i[lane];
    end
  end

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

  // Design, with lookups that hit or are stale beside the misses
  logic          [        L2_LANES-1:0] lookup_valid_i;
  l2_status_e    [        L2_LANES-1:0] miss_status_o;
  logic                                 l2_ptw_walk_valid_o;
  walk_req_t                            l2_ptw_walk_req_o;
  logic                                 l2_tlb_announce_valid_o;
  l2_slots_t                            l2_tlb_announce_o;
  logic                                 l2_tlb_walk_valid_o;
  l2_walk_resp_t                        l2_tlb_walk_resp_o;
  logic                                 l2_tlb_wake_valid_o;
  l2_slot_t                             l2_tlb_wake_o;
  logic                                 l2_epoch_busy_o;
  logic          [MISS_QUEUE_DEPTH-1:0] fill_sram_o;
  logic          [MISS_QUEUE_DEPTH-1:0] fill_super_o;
  tlb_entry_t    [MISS_QUEUE_DEPTH-1:0] fill_entry_o;

  assign lookup_valid_i = miss_valid_i | lookup_other_i;

  pgo_l2_missq u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lookup_valid_i         (lookup_valid_i),
      .lookup_req_i           (miss_req_i),
      .miss_valid_i           (miss_valid_i),
      .miss_status_o          (miss_status_o),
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
      .stale_i                (stale_i),
      .fill_sram_o            (fill_sram_o),
      .fill_super_o           (fill_super_o),
      .fill_entry_o           (fill_entry_o),
      .fill_release_i         (fill_release_i)
  );

  // Misses accepted into the queue, by L1 slot
  logic [L2_LANES-1:0] accepted;
  logic [L2_LANES-1:0] refused;
  logic [L2_LANES-1:0][DTLB_SLOT_W-1:0] lane_slot;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      accepted[lane] = miss_valid_i[lane] && (miss_status_o[lane] == L2_QUEUED);
      refused[lane] = miss_valid_i[lane] && (miss_status_o[lane] == L2_REFUSED);
      lane_slot[lane] = miss_req_i[lane].dtlb ? miss_req_i[lane].slot[DTLB_SLOT_W-1:0]
                                              : DTLB_SLOT_W'(miss_req_i[lane].slot[ITLB_SLOT_W-1:0]);
    end
  end

  logic [      ITLB_SLOTS-1:0]             itlb_open_q;
  logic [ PORT_DTLB_SLOTS-1:0]             dtlb_open_q;
  logic [      ITLB_SLOTS-1:0]             itlb_refused_q;
  logic [      ITLB_SLOTS-1:0]             itlb_due;
  logic [ PORT_DTLB_SLOTS-1:0]             dtlb_due;
  logic [ PORT_DTLB_SLOTS-1:0]             dtlb_refused_q;
  logic [      ITLB_SLOTS-1:0][PAGE_W-1:0] itlb_page_q;
  logic [ PORT_DTLB_SLOTS-1:0][PAGE_W-1:0] dtlb_page_q;

  // Walks handed out and not completed, with their pages
  logic                                    walk_take;
  logic [MISS_QUEUE_DEPTH-1:0]             walking_q;
  logic [MISS_QUEUE_DEPTH-1:0][PAGE_W-1:0] walk_page_q;
  logic                                    forward_pending_q;
  logic [          PAGE_W-1:0]             forward_page_q;
  logic                                    deliver_pending_q;
  logic [      ITLB_SLOTS-1:0]             itlb_due_q;
  logic [ PORT_DTLB_SLOTS-1:0]             dtlb_due_q;

  assign walk_take = l2_ptw_walk_valid_o && ptw_l2_walk_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      itlb_open_q       <= '0;
      dtlb_open_q       <= '0;
      walking_q         <= '0;
      forward_pending_q <= 1'b0;
      deliver_pending_q <= 1'b0;
      itlb_refused_q    <= '0;
      dtlb_refused_q    <= '0;
    end else begin
      // Answers first, then new misses, which may reuse a slot in the same cycle
      if (l2_tlb_walk_valid_o) begin
        itlb_open_q <= itlb_open_q & ~l2_tlb_walk_resp_o.itlb_slots;
        dtlb_open_q <= dtlb_open_q & ~l2_tlb_walk_resp_o.dtlb_slots;
      end
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (accepted[lane] && miss_req_i[lane].dtlb) begin
          dtlb_open_q[lane_slot[lane]] <= 1'b1;
          dtlb_page_q[lane_slot[lane]] <= miss_req_i[lane].vpn[PAGE_W-1:0];
        end
        if (accepted[lane] && !miss_req_i[lane].dtlb) begin
          itlb_open_q[lane_slot[lane][ITLB_SLOT_W-1:0]] <= 1'b1;
          itlb_page_q[lane_slot[lane][ITLB_SLOT_W-1:0]] <= miss_req_i[lane].vpn[PAGE_W-1:0];
        end
      end

      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        if (walk_take && (l2_ptw_walk_req_o.index == MQ_INDEX_W'(index))) begin
          walking_q[index]   <= 1'b1;
          walk_page_q[index] <= l2_ptw_walk_req_o.vpn[PAGE_W-1:0];
        end else if (ptw_l2_walk_valid_i && (ptw_l2_walk_resp_i.index == MQ_INDEX_W'(index))) begin
          walking_q[index] <= 1'b0;
        end
      end

      forward_pending_q <= ptw_l2_walk_valid_i;
      forward_page_q    <= walk_page_q[ptw_l2_walk_resp_i.index];
      deliver_pending_q <= forward_pending_q;
      itlb_due_q        <= itlb_due;
      dtlb_due_q        <= dtlb_due;

      // Refused slots wait for their wake-up
      if (l2_tlb_wake_valid_o && l2_tlb_wake_o.dtlb) begin
        dtlb_refused_q[l2_tlb_wake_o.slot[DTLB_SLOT_W-1:0]] <= 1'b0;
      end
      if (l2_tlb_wake_valid_o && !l2_tlb_wake_o.dtlb) begin
        itlb_refused_q[l2_tlb_wake_o.slot[ITLB_SLOT_W-1:0]] <= 1'b0;
      end
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (refused[lane] && miss_req_i[lane].dtlb) begin
          dtlb_refused_q[lane_slot[lane]] <= 1'b1;
        end
        if (refused[lane] && !miss_req_i[lane].dtlb) begin
          itlb_refused_q[lane_slot[lane][ITLB_SLOT_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Environment: one context, four pages, a slot asks again only after its answer, and a
  // refused slot only after its wake-up
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < L2_LANES; lane++) begin
        assume (miss_req_i[lane].dtlb || (miss_req_i[lane].slot < L1_SLOT_W'(ITLB_SLOTS)));
        assume (miss_req_i[lane].slot < L1_SLOT_W'(PORT_DTLB_SLOTS));
        assume (!(miss_valid_i[lane] && lookup_other_i[lane]));
        if (lookup_valid_i[lane]) begin
          if (miss_req_i[lane].dtlb) begin
            assume (!dtlb_open_q[lane_slot[lane]] && !dtlb_refused_q[lane_slot[lane]]);
          end else begin
            assume (!itlb_open_q[lane_slot[lane][ITLB_SLOT_W-1:0]]
                    && !itlb_refused_q[lane_slot[lane][ITLB_SLOT_W-1:0]]);
          end
        end
      end
      assume (!(lookup_valid_i[0] && lookup_valid_i[1] && (miss_req_i[0].dtlb == miss_req_i[1].dtlb)
                && (lane_slot[0] == lane_slot[1])));
      assume (!ptw_l2_walk_valid_i || walking_q[ptw_l2_walk_resp_i.index]);
    end
  end

  // A walk is handed out once per entry
  always_comb begin
    if (rst_ni && walk_take) begin
      walk_once : assert (!walking_q[l2_ptw_walk_req_o.index]);
    end
  end

  // A completion is announced in the next cycle and delivered in the one after, to open
  // slots only, and to every slot that was open with its page when it was announced

  always_comb begin
    for (int slot = 0; slot < ITLB_SLOTS; slot++) begin
      itlb_due[slot] = itlb_open_q[slot] && (itlb_page_q[slot] == forward_page_q);
    end
    for (int slot = 0; slot < PORT_DTLB_SLOTS; slot++) begin
      dtlb_due[slot] = dtlb_open_q[slot] && (dtlb_page_q[slot] == forward_page_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      forward_next : assert (l2_tlb_announce_valid_o == forward_pending_q);
      deliver_next : assert (l2_tlb_walk_valid_o == deliver_pending_q);
      busy_while_on_way :
      assert (l2_epoch_busy_o == (l2_tlb_announce_valid_o || l2_tlb_walk_valid_o));
      if (l2_tlb_walk_valid_o) begin
        answer_open_itlb : assert ((l2_tlb_walk_resp_o.itlb_slots & ~itlb_open_q) == '0);
        answer_open_dtlb : assert ((l2_tlb_walk_resp_o.dtlb_slots & ~dtlb_open_q) == '0);
        answer_all_itlb : assert ((itlb_due_q & ~l2_tlb_walk_resp_o.itlb_slots) == '0);
        answer_all_dtlb : assert ((dtlb_due_q & ~l2_tlb_walk_resp_o.dtlb_slots) == '0);
      end
      if (l2_tlb_wake_valid_o) begin
        wake_refused :
        assert (l2_tlb_wake_o.dtlb ? dtlb_refused_q[l2_tlb_wake_o.slot[DTLB_SLOT_W-1:0]]
                                   : itlb_refused_q[l2_tlb_wake_o.slot[ITLB_SLOT_W-1:0]]);
      end
    end
  end

  // Refused slots and the queue's list agree: each listed slot is refused and listed once,
  // and each refused slot is listed or is woken in this cycle
  logic [ITLB_SLOTS-1:0] itlb_listed;
  logic [PORT_DTLB_SLOTS-1:0] dtlb_listed;

  always_comb begin
    itlb_listed = '0;
    dtlb_listed = '0;
    for (int position = 0; position < L1_SLOTS; position++) begin
      if (LIST_W'(position) < u_dut.list_count_q) begin
        if (u_dut.list_q[position].dtlb) begin
          dtlb_listed[u_dut.list_q[position].slot[DTLB_SLOT_W-1:0]] = 1'b1;
        end else begin
          itlb_listed[u_dut.list_q[position].slot[ITLB_SLOT_W-1:0]] = 1'b1;
        end
      end
    end
    if (u_dut.l2_tlb_wake_valid_o && u_dut.l2_tlb_wake_o.dtlb) begin
      dtlb_listed[u_dut.l2_tlb_wake_o.slot[DTLB_SLOT_W-1:0]] = 1'b1;
    end
    if (u_dut.l2_tlb_wake_valid_o && !u_dut.l2_tlb_wake_o.dtlb) begin
      itlb_listed[u_dut.l2_tlb_wake_o.slot[ITLB_SLOT_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      refused_listed :
      assert ((itlb_refused_q & ~itlb_listed) == '0 && (dtlb_refused_q & ~dtlb_listed) == '0);
      refused_not_open :
      assert ((itlb_refused_q & itlb_open_q) == '0 && (dtlb_refused_q & dtlb_open_q) == '0);
      if (u_dut.l2_tlb_wake_valid_o) begin
        woken_in_range :
        assert (u_dut.l2_tlb_wake_o.slot
                < (u_dut.l2_tlb_wake_o.dtlb ? L1_SLOT_W'(PORT_DTLB_SLOTS) : L1_SLOT_W'(ITLB_SLOTS)));
      end
    end
  end

  for (genvar position = 0; position < L1_SLOTS; position++) begin : g_listed
    for (genvar other = position + 1; other < L1_SLOTS; other++) begin : g_other
      always_comb begin
        if (rst_ni && (LIST_W'(other) < u_dut.list_count_q)) begin
          listed_once : assert (u_dut.list_q[position] != u_dut.list_q[other]);
        end
      end
    end
    always_comb begin
      if (rst_ni && u_dut.l2_tlb_wake_valid_o && (LIST_W'(position) < u_dut.list_count_q)) begin
        woken_not_listed : assert (u_dut.list_q[position] != u_dut.l2_tlb_wake_o);
      end
    end
    always_comb begin
      if (rst_ni && (LIST_W'(position) < u_dut.list_count_q)) begin
        listed_in_range :
        assert (u_dut.list_q[position].slot
                < (u_dut.list_q[position].dtlb ? L1_SLOT_W'(PORT_DTLB_SLOTS) : L1_SLOT_W'(ITLB_SLOTS)));
      end
    end
  end

  for (genvar position = 0; position < L1_SLOTS; position++) begin : g_listed_refused
    always_comb begin
      if (rst_ni && (LIST_W'(position) < u_dut.list_count_q)) begin
        listed_refused :
        assert (u_dut.list_q[position].dtlb
                ? dtlb_refused_q[u_dut.list_q[position].slot[DTLB_SLOT_W-1:0]]
                : itlb_refused_q[u_dut.list_q[position].slot[ITLB_SLOT_W-1:0]]);
      end
    end
  end

  // Inductive invariants, so that the proof holds from every reachable state
  logic [MISS_QUEUE_DEPTH-1:0] live;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      live[index] = (u_dut.state_q[index] == MQ_WAIT) || (u_dut.state_q[index] == MQ_WALK)
                    || (u_dut.forward_q && (u_dut.forward_index_q == MQ_INDEX_W'(index)));
    end
  end

  always_comb begin
    if (rst_ni) begin
      hold_waits : assert (!u_dut.hold_q || (u_dut.state_q[u_dut.hold_index_q] == MQ_WAIT));
      if (forward_pending_q) begin
        forward_done : assert (u_dut.state_q[u_dut.forward_index_q] == MQ_DONE);
        forward_page :
        assert (forward_page_q == u_dut.entry_q[u_dut.forward_index_q].vpn[PAGE_W-1:0]);
      end
      deliver_follows_forward : assert (u_dut.deliver_q == deliver_pending_q);
      list_fits : assert (u_dut.list_count_q <= LIST_W'(L1_SLOTS));
    end
  end

  for (genvar index = 0; index < MISS_QUEUE_DEPTH; index++) begin : g_entry
    always_comb begin
      if (rst_ni) begin
        if (live[index]) begin
          live_request_shape :
          assert ((u_dut.entry_q[index].vpn[VPN_W-1:PAGE_W] == '0)
                                       && (u_dut.entry_q[index].ctx == '0));
        end
        walking_state : assert (walking_q[index] == (u_dut.state_q[index] == MQ_WALK));
        if (walking_q[index]) begin
          walking_page : assert (walk_page_q[index] == u_dut.entry_q[index].vpn[PAGE_W-1:0]);
        end
      end
    end

    for (genvar other = index + 1; other < MISS_QUEUE_DEPTH; other++) begin : g_other
      always_comb begin
        if (rst_ni && live[index] && live[other]) begin
          live_pages_differ : assert (u_dut.entry_q[index].vpn != u_dut.entry_q[other].vpn);
        end
      end
    end

    for (genvar slot = 0; slot < ITLB_SLOTS; slot++) begin : g_itlb
      always_comb begin
        if (rst_ni && live[index] && u_dut.entry_q[index].itlb_slots[slot]) begin
          itlb_member_open :
          assert (itlb_open_q[slot] && (itlb_page_q[slot] == u_dut.entry_q[index].vpn[PAGE_W-1:0]));
        end
      end
    end

    for (genvar slot = 0; slot < PORT_DTLB_SLOTS; slot++) begin : g_dtlb
      always_comb begin
        if (rst_ni && live[index] && u_dut.entry_q[index].dtlb_slots[slot]) begin
          dtlb_member_open :
          assert (dtlb_open_q[slot] && (dtlb_page_q[slot] == u_dut.entry_q[index].vpn[PAGE_W-1:0]));
        end
      end
    end
  end

  logic [ITLB_SLOTS-1:0] itlb_held;
  logic [PORT_DTLB_SLOTS-1:0] dtlb_held;

  always_comb begin
    itlb_held = '0;
    dtlb_held = '0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      if (live[index]) begin
        itlb_held = itlb_held | u_dut.entry_q[index].itlb_slots;
        dtlb_held = dtlb_held | u_dut.entry_q[index].dtlb_slots;
      end
    end
    if (u_dut.deliver_q) begin
      itlb_held = itlb_held | u_dut.deliver_slots_q.itlb_slots;
      dtlb_held = dtlb_held | u_dut.deliver_slots_q.dtlb_slots;
    end
  end

  always_comb begin
    if (rst_ni) begin
      itlb_open_held : assert ((itlb_open_q & ~itlb_held) == '0);
      dtlb_open_held : assert ((dtlb_open_q & ~dtlb_held) == '0);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{l2_ptw_walk_req_o, l2_tlb_walk_resp_o.result, l2_tlb_announce_o,
                            fill_sram_o, fill_super_o, fill_entry_o};

endmodule
