// Assertions of the second-level TLB, bound into every pgo_l2tlb

module pgo_l2tlb_checker
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    // Walk handshake and completions
    input logic                                                 l2_ptw_walk_valid_o,
    input logic                                                 ptw_l2_walk_ready_i,
    input walk_req_t                                            l2_ptw_walk_req_o,
    input logic                                                 ptw_l2_walk_valid_i,
    input logic            [      MQ_INDEX_W-1:0]               ptw_l2_walk_index,
    input logic                                                 l2_tlb_announce_valid_o,
    input l2_slots_t                                            l2_tlb_announce_o,
    input logic                                                 l2_tlb_walk_valid_o,
    input l2_slots_t                                            l2_tlb_walk_slots,
    input logic                                                 l2_epoch_busy_o,
    // Lookups
    input logic            [     L2_CHANNELS-1:0]               tlb_l2_req_valid_i,
    input logic            [     L2_CHANNELS-1:0]               l2_tlb_req_ready_o,
    input l2_req_t         [     L2_CHANNELS-1:0]               tlb_l2_req_i,
    input logic            [     L2_CHANNELS-1:0][         1:0] channel_count,
    input l2_req_t         [     L2_CHANNELS-1:0][         1:0] channel_req,
    input logic            [     L2_CHANNELS-1:0]               channel_grant,
    input logic            [        L2_LANES-1:0]               lane_use,
    input l2_req_t         [        L2_LANES-1:0]               lane_grant_req,
    input logic            [        L2_LANES-1:0]               l2_tlb_compare_valid_o,
    input l2_slot_t        [        L2_LANES-1:0]               l2_tlb_compare_o,
    input logic            [        L2_LANES-1:0]               l2_tlb_lookup_valid_o,
    input l2_lookup_resp_t [        L2_LANES-1:0]               l2_tlb_lookup_resp_o,
    input logic                                                 l2_tlb_wake_valid_o,
    input l2_slot_t                                             l2_tlb_wake_o,
    input logic            [        L2_LANES-1:0]               super_hit,
    input tlb_entry_t      [        L2_LANES-1:0]               super_lane_entry,
    input logic            [        L2_LANES-1:0]               lane_valid,
    input l2_req_t         [        L2_LANES-1:0]               lane_req,
    input logic            [        L2_LANES-1:0]               lane_hit,
    input tlb_entry_t      [        L2_LANES-1:0]               lane_entry,
    input logic            [        L2_LANES-1:0]               miss_valid,
    input logic            [        L2_LANES-1:0]               answer_stale,
    input logic                                                 stale,
    // Invalidations
    input logic                                                 l2_sdn_inval_ready_o,
    input logic                                                 l2_sdn_inval_busy_o,
    input logic                                                 block_valid,
    input inval_t                                               block_inval,
    // Miss queue state
    input mq_state_e       [MISS_QUEUE_DEPTH-1:0]               mq_state,
    input mq_entry_t       [MISS_QUEUE_DEPTH-1:0]               mq_entry,
    input l2_slot_t        [MISS_QUEUE_DEPTH-1:0]               mq_kept,
    // RAM ports and arrays
    input logic            [        L2_PORTS-1:0]               array_enable,
    input logic            [        L2_PORTS-1:0]               array_write,
    input logic            [        L2_PORTS-1:0][L2_SET_W-1:0] array_set,
    input logic            [        L2_PORTS-1:0][ L2_WAYS-1:0] array_ways,
    input tlb_entry_t      [        L2_PORTS-1:0]               array_entry,
    input logic            [        L2_PORTS-1:0][ L2_WAYS-1:0] array_copy,
    input logic            [        L2_LANES-1:0]               lane_large,
    input logic            [        L2_LANES-1:0]               lane_stale,
    input logic                                                 bump_valid,
    input logic            [         L2_SETS-1:0][ L2_WAYS-1:0] array_valid,
    input logic            [L2_SUPER_ENTRIES-1:0]               super_valid,
    input tlb_entry_t      [L2_SUPER_ENTRIES-1:0]               super_entry
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Walk request handshake
  walk_request_stable :
  assert property (l2_ptw_walk_valid_o && !ptw_l2_walk_ready_i |=> l2_ptw_walk_valid_o && $stable(
      l2_ptw_walk_req_o
  ));

  walk_request_waiting :
  assert property (l2_ptw_walk_valid_o |-> (mq_state[l2_ptw_walk_req_o.index] == MQ_WAIT));

  // One completion per walk: only an entry that is walking completes, and it then leaves that state
  walk_completion_walking :
  assert property (ptw_l2_walk_valid_i |-> (mq_state[ptw_l2_walk_index] == MQ_WALK));

  // A completion is announced in the next cycle and delivered in the one after, to the
  // announced slots, and no bump can fall in either cycle
  walk_completion_announced :
  assert property (ptw_l2_walk_valid_i |=> l2_tlb_announce_valid_o);

  walk_announced_delivered :
  assert property (l2_tlb_announce_valid_o |=> l2_tlb_walk_valid_o
                   && (l2_tlb_walk_slots.itlb_slots == $past(
      l2_tlb_announce_o.itlb_slots
  )) && (l2_tlb_walk_slots.dtlb_slots == $past(
      l2_tlb_announce_o.dtlb_slots
  )));

  walk_delivery_announced :
  assert property (l2_tlb_walk_valid_o |-> $past(l2_tlb_announce_valid_o));

  walk_results_busy :
  assert property ((l2_tlb_announce_valid_o || l2_tlb_walk_valid_o) |-> l2_epoch_busy_o);

  // Each waiting slot is held by exactly one queued or walking entry
  logic [ITLB_SLOTS-1:0] itlb_twice;
  logic [PORT_DTLB_SLOTS-1:0] dtlb_twice;

  always_comb begin
    logic [ITLB_SLOTS-1:0] itlb_seen;
    logic [PORT_DTLB_SLOTS-1:0] dtlb_seen;
    itlb_seen  = '0;
    dtlb_seen  = '0;
    itlb_twice = '0;
    dtlb_twice = '0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      if ((mq_state[index] == MQ_WAIT) || (mq_state[index] == MQ_WALK)) begin
        itlb_twice = itlb_twice | (itlb_seen & mq_entry[index].itlb_slots);
        dtlb_twice = dtlb_twice | (dtlb_seen & mq_entry[index].dtlb_slots);
        itlb_seen  = itlb_seen | mq_entry[index].itlb_slots;
        dtlb_seen  = dtlb_seen | mq_entry[index].dtlb_slots;
      end
    end
  end

  slot_in_one_entry :
  assert property ((itlb_twice == '0) && (dtlb_twice == '0));

  // Misses that differ only in privilege share one walk: no two waiting or walking entries
  // hold one page in one context
  logic walk_twice;

  always_comb begin
    walk_twice = 1'b0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      for (int other = index + 1; other < MISS_QUEUE_DEPTH; other++) begin
        logic both_live;
        logic same_page;
        both_live = ((mq_state[index] == MQ_WAIT) || (mq_state[index] == MQ_WALK))
                 && ((mq_state[other] == MQ_WAIT) || (mq_state[other] == MQ_WALK));
        same_page = (mq_entry[index].vpn == mq_entry[other].vpn) &&
            same_context(mq_entry[index].ctx, mq_entry[other].ctx);
        if (both_live && same_page) begin
          walk_twice = 1'b1;
        end
      end
    end
  end

  one_walk_per_page :
  assert property (!walk_twice);

  logic [ITLB_SLOTS-1:0] mq_entry_itlb_waiting;
  logic [PORT_DTLB_SLOTS-1:0] mq_entry_dtlb_waiting;

  always_comb begin
    mq_entry_itlb_waiting = '0;
    mq_entry_dtlb_waiting = '0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      if ((mq_state[index] == MQ_WAIT) || (mq_state[index] == MQ_WALK)) begin
        mq_entry_itlb_waiting = mq_entry_itlb_waiting | mq_entry[index].itlb_slots;
        mq_entry_dtlb_waiting = mq_entry_dtlb_waiting | mq_entry[index].dtlb_slots;
      end
    end
  end

  // Lookups: every grant is compared in the next cycle and answered in the one after, on its
  // lane and with its slot, so no answer is lost or given twice
  lane_compared_after_grant :
  assert property (l2_tlb_compare_valid_o == $past(lane_use));

  lane_answered_after_compare :
  assert property (l2_tlb_lookup_valid_o == $past(l2_tlb_compare_valid_o));

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_lane_answer
    lane_answer_slot :
    assert property (l2_tlb_lookup_valid_o[lane] |-> (l2_tlb_lookup_resp_o[lane].dtlb == $past(
        l2_tlb_compare_o[lane].dtlb
    )) && (l2_tlb_lookup_resp_o[lane].slot == $past(
        l2_tlb_compare_o[lane].slot
    )));

    // A stale answer needs a bump or an invalidation in one of the lookup's three cycles
    lane_stale_cause :
    assert property (l2_tlb_lookup_valid_o[lane] && (l2_tlb_lookup_resp_o[lane].status == L2_STALE)
                     |-> stale || $past(
        stale
    ) || $past(
        stale, 2
    ));

    // A stale lookup takes nothing from the queue
    lane_stale_takes_nothing :
    assert property (answer_stale[lane] |-> !miss_valid[lane]);
  end

  // Channels: the checker keeps the slots taken on each channel, in order, and the grant must
  // take the oldest, within four cycles of it becoming the oldest
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned HEAD_LIMIT = 3;

  l2_slot_t [L2_CHANNELS-1:0][QUEUE_DEPTH-1:0] queue_q;
  logic     [L2_CHANNELS-1:0][            1:0] queue_count_q;
  logic     [L2_CHANNELS-1:0][            1:0] head_age_q;
  logic     [L2_CHANNELS-1:0]                  take;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      take[channel] = tlb_l2_req_valid_i[channel] && l2_tlb_req_ready_o[channel];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
      head_age_q    <= '0;
    end else begin
      for (int channel = 0; channel < L2_CHANNELS; channel++) begin
        l2_slot_t [QUEUE_DEPTH-1:0] queue;
        logic     [            1:0] count;
        queue = queue_q[channel];
        count = queue_count_q[channel];
        if (channel_grant[channel] && (count != '0)) begin
          queue[0] = queue[1];
          count    = count - 2'd1;
        end
        if (take[channel] && (count < 2'(QUEUE_DEPTH))) begin
          queue[count[0]].dtlb = tlb_l2_req_i[channel].dtlb;
          queue[count[0]].slot = tlb_l2_req_i[channel].slot;
          count                = count + 2'd1;
        end
        queue_q[channel]       <= queue;
        queue_count_q[channel] <= count;
        if (channel_grant[channel] || (queue_count_q[channel] == '0)) begin
          head_age_q[channel] <= '0;
        end else if (head_age_q[channel] != '1) begin
          head_age_q[channel] <= head_age_q[channel] + 2'd1;
        end
      end
    end
  end

  for (genvar channel = 0; channel < L2_CHANNELS; channel++) begin : gen_channel
    channel_ready_below_two :
    assert property (l2_tlb_req_ready_o[channel] |-> (queue_count_q[channel] < 2'(QUEUE_DEPTH)));

    channel_count_kept :
    assert property (channel_count[channel] == queue_count_q[channel]);

    channel_grants_oldest :
    assert property (channel_grant[channel] |-> (queue_count_q[channel] != '0));

    channel_head_granted_in_time :
    assert property ((queue_count_q[channel] != '0) && (32'(head_age_q[channel]) >= HEAD_LIMIT)
                     |-> channel_grant[channel]);
  end

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_lane_order
    logic [L2_CHANNELS-1:0] owner;
    for (genvar channel = 0; channel < L2_CHANNELS; channel++) begin : gen_owner
      assign owner[channel] = channel_grant[channel] && (queue_q[channel][0].dtlb == lane_grant_req[lane].dtlb)
          && (queue_q[channel][0].slot == lane_grant_req[lane].slot);
    end

    lane_takes_oldest :
    assert property (lane_use[lane] |-> (owner != '0));
  end

  // One lookup in flight per L1 slot: a slot in a channel is in no lane, and the two lanes
  // and the channels hold distinct slots
  typedef struct packed {
    logic                 valid;
    logic                 dtlb;
    logic [L1_SLOT_W-1:0] slot;
  } flight_t;

  localparam int unsigned FLIGHTS = QUEUE_DEPTH * L2_CHANNELS + 2 * L2_LANES;
  flight_t [FLIGHTS-1:0] flight;
  logic                  flight_twice;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      for (int position = 0; position < QUEUE_DEPTH; position++) begin
        flight[QUEUE_DEPTH*channel+position] = '{
            32'(channel_count[channel]) > position,
            channel_req[channel][position].dtlb,
            channel_req[channel][position].slot
        };
      end
    end
    for (int lane = 0; lane < L2_LANES; lane++) begin
      flight[QUEUE_DEPTH*L2_CHANNELS+lane] = '{
          l2_tlb_compare_valid_o[lane],
          l2_tlb_compare_o[lane].dtlb,
          l2_tlb_compare_o[lane].slot
      };
      flight[QUEUE_DEPTH*L2_CHANNELS+L2_LANES+lane] = '{
          l2_tlb_lookup_valid_o[lane],
          l2_tlb_lookup_resp_o[lane].dtlb,
          l2_tlb_lookup_resp_o[lane].slot
      };
    end
    flight_twice = 1'b0;
    for (int first = 0; first < FLIGHTS; first++) begin
      for (int second = first + 1; second < FLIGHTS; second++) begin
        if (flight[first].valid && flight[second].valid && (flight[first].dtlb == flight[second].dtlb)
            && (flight[first].slot == flight[second].slot)) begin
          flight_twice = 1'b1;
        end
      end
    end
  end

  one_lookup_per_slot :
  assert property (!flight_twice);

  // Refused slots, in the order of refusal, kept here apart from the queue's own list
  localparam int unsigned LIST_W = $clog2(L1_SLOTS + 1);
  l2_slot_t [L1_SLOTS-1:0] order_q;
  logic     [  LIST_W-1:0] order_count_q;
  logic     [  LIST_W-1:0] order_pushes;
  logic                    order_overflow;

  always_comb begin
    order_pushes = '0;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (l2_tlb_lookup_valid_o[lane] && (l2_tlb_lookup_resp_o[lane].status == L2_REFUSED)) begin
        order_pushes = order_pushes + LIST_W'(1);
      end
    end
    order_overflow = (32'(order_count_q) + 32'(order_pushes)) > L1_SLOTS;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      l2_slot_t [L1_SLOTS-1:0] order_next;
      logic     [  LIST_W-1:0] tail;
      order_next = order_q;
      tail       = order_count_q;
      if (l2_tlb_wake_valid_o && (order_count_q != '0)) begin
        for (int position = 0; position < L1_SLOTS - 1; position++) begin
          order_next[position] = order_q[position+1];
        end
        tail = tail - LIST_W'(1);
      end
      for (int lane = 0; lane < L2_LANES; lane++) begin
        if (l2_tlb_lookup_valid_o[lane] && (l2_tlb_lookup_resp_o[lane].status == L2_REFUSED)
            && (32'(tail) < L1_SLOTS)) begin
          order_next[tail].dtlb = l2_tlb_lookup_resp_o[lane].dtlb;
          order_next[tail].slot = l2_tlb_lookup_resp_o[lane].slot;
          tail                  = tail + LIST_W'(1);
        end
      end
      order_q       <= order_next;
      order_count_q <= tail;
    end
  end

  refused_slots_fit :
  assert property (!order_overflow);

  // Wake-ups go to the oldest refused slot, one a cycle, and only while one waits
  refused_woken_in_order :
  assert property (l2_tlb_wake_valid_o |-> (order_count_q != '0) && (l2_tlb_wake_o == order_q[0]));

  // A refused slot waits for no more freed entries than the slots refused before it: an entry
  // that is free while refused slots wait is kept for one of them, and its slot woken, at once
  logic [MISS_QUEUE_DEPTH-1:0] mq_free;
  logic [MISS_QUEUE_DEPTH-1:0] mq_kept_entries;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      mq_free[index]         = mq_state[index] == MQ_FREE;
      mq_kept_entries[index] = mq_state[index] == MQ_KEPT;
    end
  end

  // The head woken in this cycle was taken off the queue's own list in the cycle before
  free_entry_kept_for_refused :
  assert property ((32'(order_count_q) > 32'(l2_tlb_wake_valid_o)) && (mq_free != '0)
                   |=> l2_tlb_wake_valid_o);

  // A kept entry is held for exactly one woken slot, which is no longer listed, waits on no
  // entry, and is answered within the bound of the specification
  localparam int unsigned KEPT_LIMIT = 15;
  logic [MISS_QUEUE_DEPTH-1:0]      kept_shared;
  logic [MISS_QUEUE_DEPTH-1:0]      kept_listed;
  logic [MISS_QUEUE_DEPTH-1:0][4:0] kept_age_q;

  always_comb begin
    kept_shared = '0;
    kept_listed = '0;
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      for (int other = 0; other < MISS_QUEUE_DEPTH; other++) begin
        if ((other != index) && mq_kept_entries[index] && mq_kept_entries[other]
            && (mq_kept[index] == mq_kept[other])) begin
          kept_shared[index] = 1'b1;
        end
      end
      for (int position = 0; position < L1_SLOTS; position++) begin
        // The head that is woken in this cycle leaves the list at its end
        if (mq_kept_entries[index] && (position < 32'(order_count_q))
            && !(l2_tlb_wake_valid_o && (position == 0)) && (order_q[position] == mq_kept[index])) begin
          kept_listed[index] = 1'b1;
        end
      end
    end
  end

  // An entry passed on to the next slot counts again from its new wake-up
  l2_slot_t [MISS_QUEUE_DEPTH-1:0] kept_slot_q;

  always_ff @(posedge clk_i) begin
    kept_slot_q <= mq_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_age_q <= '0;
    end else begin
      for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
        if (!mq_kept_entries[index] || (mq_kept[index] != kept_slot_q[index])) begin
          kept_age_q[index] <= '0;
        end else if (kept_age_q[index] != '1) begin
          kept_age_q[index] <= kept_age_q[index] + 5'd1;
        end
      end
    end
  end

  for (genvar index = 0; index < MISS_QUEUE_DEPTH; index++) begin : gen_kept
    kept_for_one_slot :
    assert property (!kept_shared[index] && !kept_listed[index]);

    kept_slot_waits_on_nothing :
    assert property (mq_kept_entries[index] |->
      (mq_kept[index].dtlb ? !(|(mq_entry_dtlb_waiting & (PORT_DTLB_SLOTS'(1) << mq_kept[index].slot)))
                           : !(|(mq_entry_itlb_waiting & (ITLB_SLOTS'(1) << mq_kept[index].slot)))));

    kept_answered_in_time :
    assert property (32'(kept_age_q[index]) <= KEPT_LIMIT);
  end

  // Invalidation handshake
  inval_busy_not_ready :
  assert property (l2_sdn_inval_busy_o |-> !l2_sdn_inval_ready_o);

  // A running probe or sweep never lets an SRAM entry that it covers hit
  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_lane
    sweep_covered_no_hit :
    assert property (lane_valid[lane] && lane_hit[lane] && block_valid |-> !inval_match(
        lane_entry[lane], block_inval
    ));
  end

  // A write never meets an access to its set on the other port
  ram_port_conflict :
  assert property (
    !(array_enable[0] && array_enable[1] && (array_write[0] || array_write[1])
      && (array_set[0] == array_set[1])));

  // Shadow of the SRAM entries for the duplicate check. The array sets its valid
  // bits one cycle after the RAM write, so the check runs two cycles after it.
  tlb_entry_t [ L2_SETS-1:0][L2_WAYS-1:0] shadow_q;
  logic                                   written_q;
  logic       [L2_SET_W-1:0]              written_set_q;
  logic                                   settled_q;
  logic       [L2_SET_W-1:0]              settled_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= 1'b0;
      written_set_q <= '0;
      settled_q     <= 1'b0;
      settled_set_q <= '0;
    end else begin
      written_q     <= 1'b0;
      settled_q     <= written_q;
      settled_set_q <= written_set_q;
      for (int port = 0; port < L2_PORTS; port++) begin
        for (int way = 0; way < L2_WAYS; way++) begin
          if (array_enable[port] && array_write[port] && array_ways[port][way]) begin
            shadow_q[array_set[port]][way] <= array_entry[port];
          end
        end
        if (array_enable[port] && array_write[port]) begin
          written_q     <= 1'b1;
          written_set_q <= array_set[port];
        end
      end
    end
  end

  logic set_duplicate;

  always_comb begin
    set_duplicate = 1'b0;
    for (int first = 0; first < L2_WAYS; first++) begin
      for (int second = first + 1; second < L2_WAYS; second++) begin
        if (array_valid[settled_set_q][first] && array_valid[settled_set_q][second]
            && same_page_context(
                shadow_q[settled_set_q][first], shadow_q[settled_set_q][second]
            )) begin
          set_duplicate = 1'b1;
        end
      end
    end
  end

  sram_no_duplicate :
  assert property (settled_q |-> !set_duplicate);

  // Reference of the SRAM lookups. A port that reads set S in address cycle a compares in a+1
  // with the valid flops as they stand in a+1, which hold the clears of a, less every way
  // written in a-1, whose valid bit the flops take only in a. A bump in a leaves its ways valid
  // in the port's copy, but every lookup of that cycle is stale.
  logic [L2_PORTS-1:0]               read_port_q;
  logic [L2_PORTS-1:0][L2_SET_W-1:0] read_port_set_q;
  logic                              bump_q;
  logic [L2_PORTS-1:0]               write_recent_q;
  logic [L2_PORTS-1:0][L2_SET_W-1:0] write_recent_set_q;
  logic [L2_PORTS-1:0][ L2_WAYS-1:0] write_recent_ways_q;
  logic [L2_PORTS-1:0]               write_older_q;
  logic [L2_PORTS-1:0][L2_SET_W-1:0] write_older_set_q;
  logic [L2_PORTS-1:0][ L2_WAYS-1:0] write_older_ways_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_port_q    <= '0;
      bump_q         <= 1'b0;
      write_recent_q <= '0;
      write_older_q  <= '0;
    end else begin
      read_port_q    <= array_enable & ~array_write;
      bump_q         <= bump_valid;
      write_recent_q <= array_enable & array_write;
      write_older_q  <= write_recent_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_port_set_q     <= array_set;
    write_recent_set_q  <= array_set;
    write_recent_ways_q <= array_ways;
    write_older_set_q   <= write_recent_set_q;
    write_older_ways_q  <= write_recent_ways_q;
  end

  function automatic logic [L2_WAYS-1:0] reference_valid(logic [L2_SET_W-1:0] set);
    logic [L2_WAYS-1:0] valid;
    valid = array_valid[set];
    for (int port = 0; port < L2_PORTS; port++) begin
      if (write_older_q[port] && (write_older_set_q[port] == set)) begin
        valid = valid & ~write_older_ways_q[port];
      end
    end
    return valid;
  endfunction

  // The assertions sample a signal, since a function called in one reads the array as it
  // stands after the clock edge
  logic [L2_PORTS-1:0][L2_WAYS-1:0] copy_reference;

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      copy_reference[port] = reference_valid(read_port_set_q[port]);
    end
  end

  for (genvar port = 0; port < L2_PORTS; port++) begin : gen_copy
    sram_copy_covers_reference :
    assert property (read_port_q[port] |-> (copy_reference[port] & ~array_copy[port]) == '0);

    sram_copy_within_reference :
    assert property (read_port_q[port] && !bump_q
                     |-> (array_copy[port] & ~copy_reference[port]) == '0);
  end

  // Lane hit: the 4 KiB probe's ways in order, then the 64 KiB probe's, each under the reference
  // valid bits and the running probe's or sweep's mask, with the entry as it was written. A
  // force-walk lane never hits.
  logic       [L2_LANES-1:0] sram_expect_hit;
  tlb_entry_t [L2_LANES-1:0] sram_expect_entry;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      logic [L2_SET_W-1:0] set;
      logic [ L2_WAYS-1:0] valid;
      sram_expect_hit[lane]   = 1'b0;
      sram_expect_entry[lane] = '0;
      for (int probe = 1; probe >= 0; probe--) begin
        set   = lane_req[lane].vpn[4*probe+:L2_SET_W];
        valid = reference_valid(set);
        if (lane_req[lane].force_walk || ((probe == 1) && !lane_large[lane])) begin
          valid = '0;
        end
        for (int way = L2_WAYS - 1; way >= 0; way--) begin
          if (valid[way] && entry_match(
                  shadow_q[set][way], lane_req[lane].vpn, lane_req[lane].ctx
              ) && !(block_valid && inval_match(
                  shadow_q[set][way], block_inval
              ))) begin
            sram_expect_hit[lane]   = 1'b1;
            sram_expect_entry[lane] = shadow_q[set][way];
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : gen_sram_search
    sram_search_hit :
    assert property (lane_valid[lane] && !lane_stale[lane]
                     |-> lane_hit[lane] == sram_expect_hit[lane]);

    sram_search_entry :
    assert property (lane_valid[lane] && !lane_stale[lane] && sram_expect_hit[lane]
                     |-> lane_entry[lane] == sram_expect_entry[lane]);
  end

  // Superpage array: no two valid entries with one page and context
  logic super_duplicate;

  always_comb begin
    super_duplicate = 1'b0;
    for (int first = 0; first < L2_SUPER_ENTRIES; first++) begin
      for (int second = first + 1; second < L2_SUPER_ENTRIES; second++) begin
        if (super_valid[first] && super_valid[second] && same_page_context(
                super_entry[first], super_entry[second]
            )) begin
          super_duplicate = 1'b1;
        end
      end
    end
  end

  super_no_duplicate :
  assert property (!super_duplicate);

  // Superpage search: the pick registered in the address cycle gives the same answer
  // as a search of the array as it stands in the compare cycle. A clear in the address
  // cycle can turn the pick into a miss while a higher entry still matches, and the
  // lookup is stale then.
  logic       [L2_LANES-1:0] super_expect_hit;
  tlb_entry_t [L2_LANES-1:0] super_expect_entry;

  always_comb begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      super_expect_hit[lane]   = 1'b0;
      super_expect_entry[lane] = '0;
      for (int index = L2_SUPER_ENTRIES - 1; index >= 0; index--) begin
        if (super_valid[index] && entry_match(
                super_entry[index], lane_req[lane].vpn, lane_req[lane].ctx
            )) begin
          super_expect_hit[lane]   = lane_valid[lane] && !lane_req[lane].force_walk;
          super_expect_entry[lane] = super_entry[index];
        end
      end
    end
  end

  for (genvar lane = 0; lane < L2_LANES; lane++) begin : g_super_search
    super_search_hit :
    assert property (!lane_stale[lane] |-> (super_hit[lane] == super_expect_hit[lane]));

    super_search_entry :
    assert property (!lane_stale[lane] && super_expect_hit[lane]
        |-> (super_lane_entry[lane] == super_expect_entry[lane]));
  end

endmodule

bind pgo_l2tlb pgo_l2tlb_checker u_pgo_l2tlb_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .l2_ptw_walk_valid_o    (l2_ptw_walk_valid_o),
    .ptw_l2_walk_ready_i    (ptw_l2_walk_ready_i),
    .l2_ptw_walk_req_o      (l2_ptw_walk_req_o),
    .ptw_l2_walk_valid_i    (ptw_l2_walk_valid_i),
    .ptw_l2_walk_index      (ptw_l2_walk_resp_i.index),
    .l2_tlb_announce_valid_o(l2_tlb_announce_valid_o),
    .l2_tlb_announce_o      (l2_tlb_announce_o),
    .l2_tlb_walk_valid_o    (l2_tlb_walk_valid_o),
    .l2_tlb_walk_slots      ({l2_tlb_walk_resp_o.itlb_slots, l2_tlb_walk_resp_o.dtlb_slots}),
    .l2_epoch_busy_o        (l2_epoch_busy_o),
    .tlb_l2_req_valid_i     (tlb_l2_req_valid_i),
    .l2_tlb_req_ready_o     (l2_tlb_req_ready_o),
    .tlb_l2_req_i           (tlb_l2_req_i),
    .channel_count          (u_sram.u_issue.count_q),
    .channel_req            (u_sram.u_issue.entry_q),
    .channel_grant          (u_sram.u_issue.grant),
    .lane_use               (u_sram.u_issue.lane_use),
    .lane_grant_req         (u_sram.u_issue.lane_req),
    .l2_tlb_compare_valid_o (l2_tlb_compare_valid_o),
    .l2_tlb_compare_o       (l2_tlb_compare_o),
    .l2_tlb_lookup_valid_o  (l2_tlb_lookup_valid_o),
    .l2_tlb_lookup_resp_o   (l2_tlb_lookup_resp_o),
    .l2_tlb_wake_valid_o    (l2_tlb_wake_valid_o),
    .l2_tlb_wake_o          (l2_tlb_wake_o),
    .super_hit              (u_super.search_hit),
    .super_lane_entry       (u_super.search_entry),
    .lane_valid             (u_sram.lane_valid_o),
    .lane_req               (u_sram.lane_req_o),
    .lane_hit               (u_sram.lane_hit),
    .lane_entry             (u_sram.lane_entry),
    .miss_valid             (u_answer.miss_valid),
    .answer_stale           (u_answer.answer_stale),
    .stale                  (epoch_bump_valid_i || (sdn_inval_valid_i && l2_sdn_inval_ready_o)),
    .l2_sdn_inval_ready_o   (l2_sdn_inval_ready_o),
    .l2_sdn_inval_busy_o    (l2_sdn_inval_busy_o),
    .block_valid            (u_sram.block_valid),
    .block_inval            (u_sram.block_inval),
    .mq_state               (u_answer.u_missq.state_q),
    .mq_entry               (u_answer.u_missq.entry_q),
    .mq_kept                (u_answer.u_missq.kept_q),
    .array_enable           (u_sram.array_enable),
    .array_write            (u_sram.array_write),
    .array_set              (u_sram.array_set),
    .array_ways             (u_sram.array_ways),
    .array_entry            (u_sram.array_entry),
    .array_copy             (u_sram.read_valid),
    .lane_large             (u_sram.lane_large),
    .lane_stale             (u_sram.lane_stale_o),
    .bump_valid             (epoch_bump_valid_i),
    .array_valid            (u_sram.u_array.valid_q),
    .super_valid            (u_super.valid_q),
    .super_entry            (u_super.entry_q)
);
