// Assertions on the ownership checker: the stale rules, the marks and discards, data that names
// no enclave, and the bump wait

module pgo_own_checker
  import pgo_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned READS = OWN_READS,
    localparam int unsigned REGION_W = PPN_W - (21 - OFFSET_W)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ptw_own_req_valid_i,
    input logic        own_ptw_req_ready_o,
    input own_req_t    ptw_own_req_i,
    input logic        own_ptw_resp_valid_o,
    input own_resp_t   own_ptw_resp_o,
    input logic        own_axi_read_valid_o,
    input logic        axi_own_read_ready_i,
    input read_req_t   own_axi_read_o,
    input logic        axi_own_resp_valid_i,
    input read_resp_t  axi_own_resp_i,
    input own_config_t regs_own_config_i,
    input logic        epoch_bump_valid_i,
    input bump_t       epoch_bump_i,
    input logic        epoch_hold_i,
    input logic        own_epoch_busy_o,
    input logic        own_epoch_resent_o,

    // Internal state
    input logic                                               stale,
    input logic                                               fill_valid,
    input logic                                               p1_valid_q,
    input logic                                               p1_redo_q,
    input logic                                               p2_valid_q,
    input logic                                               p2_redo_q,
    input logic                                               p2_live,
    input logic            [$clog2(SLOTS)-1:0]                p2_slot_q,
    input logic                                               p2_first,
    input logic                                               p2_drop,
    input logic                                               p2_discard,
    input logic                                               p2_respond,
    input own_page_entry_t                                    p2_found,
    input logic                                               p2_from_word,
    input logic                                               p2_uniform_q,
    input logic                                               merge_any,
    input logic            [$clog2(READS)-1:0]                merge_read,
    input logic            [        READS-1:0]                read_valid_q,
    input logic            [        READS-1:0]                read_stale_q,
    input logic            [        READS-1:0]                read_marked_q,
    input logic            [        SLOTS-1:0][          2:0] slot_state_q,
    input logic            [        SLOTS-1:0][          1:0] slot_carry_q,
    input logic            [        SLOTS-1:0][          1:0] slot_pass_q,
    input logic            [        SLOTS-1:0][ENCLAVE_W-1:0] slot_enclave_q,
    input logic            [        SLOTS-1:0]                slot_table_q,
    input logic                                               launch_new,
    input logic                                               launch_replay,
    input logic                                               launch_resend,
    input logic            [$clog2(SLOTS)-1:0]                free_slot,
    input logic            [$clog2(SLOTS)-1:0]                ready_slot,

    // Where the data of each check comes from
    input logic            [              1:0]                    p1_carry,
    input logic            [     REGION_W-1:0]                    p1_region,
    input logic            [              1:0]                    p2_step,
    input own_page_entry_t                                        p2_entry_q,
    input logic                                                   p2_desc_found,
    input logic                                                   p2_allocate,
    input logic            [$clog2(READS)-1:0]                    read_free,
    input logic                                                   resp_take,
    input logic            [$clog2(READS)-1:0]                    resp_read,
    input logic            [        SLOTS-1:0][$clog2(READS)-1:0] slot_read_q,
    input logic            [        SLOTS-1:0]                    slot_word_level_q,
    input logic            [        SLOTS-1:0]                    slot_fresh_only_q,
    input logic            [        SLOTS-1:0]                    slot_back
);

  localparam int unsigned TAGS = 1 << READ_TAG_W;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_PIPE = 3'd1;
  localparam logic [2:0] SLOT_WAIT_READ = 3'd2;
  localparam logic [1:0] CARRY_NONE = 2'd0;
  localparam logic [1:0] CARRY_ERROR = 2'd3;
  localparam logic [1:0] STEP_WORD = 2'd2;
  localparam logic [1:0] PASS_RESENT = 2'd2;

  logic req_fire;
  logic read_fire;

  assign req_fire  = ptw_own_req_valid_i && own_ptw_req_ready_o;
  assign read_fire = own_axi_read_valid_o && axi_own_read_ready_i;

  // Checks and reads in flight, seen at the ports
  logic [TAGS-1:0] check_open_q;
  logic [TAGS-1:0] read_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q <= '0;
      read_open_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (req_fire && (ptw_own_req_i.tag == READ_TAG_W'(t))) begin
          check_open_q[t] <= 1'b1;
        end else if (own_ptw_resp_valid_o && (own_ptw_resp_o.tag == READ_TAG_W'(t))) begin
          check_open_q[t] <= 1'b0;
        end
        if (read_fire && (own_axi_read_o.tag == READ_TAG_W'(t))) begin
          read_open_q[t] <= 1'b1;
        end else if (axi_own_resp_valid_i && (axi_own_resp_i.tag == READ_TAG_W'(t))) begin
          read_open_q[t] <= 1'b0;
        end
      end
    end
  end

  logic slots_clean;

  always_comb begin
    slots_clean = 1'b1;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if ((slot_state_q[i] != SLOT_FREE) && (slot_state_q[i] != SLOT_PIPE)
          && (slot_carry_q[i] != CARRY_NONE)) begin
        slots_clean = 1'b0;
      end
    end
  end

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !own_ptw_req_ready_o && !own_ptw_resp_valid_o && !own_axi_read_valid_o);

  // Each check answered once; a tag may be reused in the cycle of its answer
  check_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> !check_open_q[ptw_own_req_i.tag]
      || (own_ptw_resp_valid_o && (own_ptw_resp_o.tag == ptw_own_req_i.tag)));

  answer_open_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_ptw_resp_valid_o |-> check_open_q[own_ptw_resp_o.tag]);

  // A dropped check answers with an error whatever the configuration
  disabled_is_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_ptw_resp_valid_o
      && !own_ptw_resp_o.error && $past(
      !regs_own_config_i.enable, 2
  ) && $past(
      !regs_own_config_i.enable, 3
  ) |-> own_ptw_resp_o.entry.owned && (own_ptw_resp_o.entry.owner == '0) &&
      (own_ptw_resp_o.granule == GRANULE_ANY));

  error_denies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_ptw_resp_valid_o && own_ptw_resp_o.error |-> !own_ptw_resp_o.entry.owned);

  // Reads: at most OWN_READS in flight, each answered once, key 0, payload held
  reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(read_open_q) <= READS);

  read_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_fire |-> !read_open_q[own_axi_read_o.tag] && (own_axi_read_o.key == '0));

  read_resp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_own_resp_valid_i |-> read_open_q[axi_own_resp_i.tag]);

  read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_axi_read_valid_o && !axi_own_read_ready_i |=> own_axi_read_valid_o
      && $stable(
      own_axi_read_o
  ));

  // Stale and marked data never fills the cache, nor does data in a broadcast cycle
  fill_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> !stale && !epoch_bump_valid_i
      && !read_stale_q[axi_own_resp_i.tag[$clog2(
      READS
  )-1:0]] && !read_marked_q[axi_own_resp_i.tag[$clog2(
      READS
  )-1:0]]);

  no_answer_after_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |=> !own_ptw_resp_valid_o);

  stale_clears_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |=> slots_clean);

  stale_redoes_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stale |=> (!p1_valid_q || p1_redo_q) && (!p2_valid_q || p2_redo_q));

  // Bump wait: under the hold no check starts and only checks sent again replay, and a bump
  // finds the pipeline empty and no check sent again
  hold_blocks_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_hold_i |-> !own_ptw_req_ready_o);

  hold_blocks_first_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_hold_i && launch_replay |-> slot_pass_q[ready_slot] == PASS_RESENT);

  answer_under_hold_resent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_ptw_resp_valid_o && $past(
      epoch_hold_i, 3
  ) |-> $past(
      !p2_first
  ));

  busy_covers_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_ptw_resp_valid_o || p1_valid_q || p2_valid_q |-> own_epoch_busy_o);

  bump_pipeline_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i |-> !p1_valid_q && !p2_valid_q && !own_ptw_resp_valid_o
      && !own_epoch_resent_o && !launch_new && !launch_replay);

  no_merge_on_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_live && merge_any |-> read_valid_q[merge_read] && !read_stale_q[merge_read]
      && !read_marked_q[merge_read]);

  // Marks seen from the bumps: enclaves bumped while each slot held data, cleared when a slot
  // starts a check or is sent again. The host is left out for table-page checks.
  logic [SLOTS-1:0][ENCLAVES-1:0] seen_q;
  logic [SLOTS-1:0]               discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      discarded_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (launch_new && (free_slot == SLOT_W'(i))) begin
          seen_q[i]      <= '0;
          discarded_q[i] <= 1'b0;
        end else if (launch_resend && (ready_slot == SLOT_W'(i))) begin
          seen_q[i] <= '0;
        end else if (epoch_bump_valid_i && (slot_state_q[i] != SLOT_FREE)
                     && !(slot_table_q[i] && (epoch_bump_i.enclave == '0))) begin
          seen_q[i][epoch_bump_i.enclave] <= 1'b1;
        end
        if (p2_valid_q && (p2_slot_q == SLOT_W'(i)) && p2_discard) begin
          discarded_q[i] <= 1'b1;
        end
      end
    end
  end

  logic [ ENCLAVES-1:0] p2_seen;
  logic [ENCLAVE_W-1:0] p2_requester;

  assign p2_seen      = seen_q[p2_slot_q];
  assign p2_requester = slot_enclave_q[p2_slot_q];

  // No check is answered from an entry that names an enclave bumped while it ran, or for a
  // requester bumped meanwhile, and no check is discarded twice
  answer_not_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_valid_q && p2_respond && !p2_drop |-> !p2_seen[p2_requester]
      && !((p2_from_word || p2_uniform_q) && p2_found.owned && p2_seen[p2_found.owner]));

  discard_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_valid_q && p2_discard |-> !discarded_q[p2_slot_q] && p2_first);

  drop_for_bumped_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_valid_q && p2_drop |-> (p2_requester != '0) && p2_seen[p2_requester]);

  resent_never_bumped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i |-> !own_epoch_resent_o);

  // Age of the data that each check uses, kept from the events alone. A read allocated before
  // a check was accepted is old for that check, and so is anything taken from the cache or the
  // fill forward. A word is old when its descriptor was.
  logic [READS-1:0][SLOTS-1:0] read_older_q;
  logic [SLOTS-1:0]            carried_old_q;
  logic [SLOTS-1:0]            desc_old_q;
  logic                        p1_carried_old_q;
  logic                        p2_old_q;
  logic                        p2_exempt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_older_q     <= '0;
      carried_old_q    <= '0;
      desc_old_q       <= '0;
      p1_carried_old_q <= 1'b0;
      p2_old_q         <= 1'b0;
      p2_exempt_q      <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < READS; r++) begin
        for (int unsigned i = 0; i < SLOTS; i++) begin
          if (p2_allocate && (read_free == $clog2(READS)'(r))) begin
            read_older_q[r][i] <= 1'b0;
          end else if (launch_new && (free_slot == SLOT_W'(i))) begin
            read_older_q[r][i] <= read_valid_q[r];
          end
        end
      end

      if (launch_replay) begin
        p1_carried_old_q <= carried_old_q[ready_slot];
      end

      // Stage 1 takes its descriptor from the cache unless it carries data. Pages beyond the
      // limit, read errors and disabled checks read nothing.
      if (p1_valid_q) begin
        p2_old_q <= (p1_carry == CARRY_NONE) || p1_carried_old_q;
        p2_exempt_q <= !regs_own_config_i.enable || (p1_carry == CARRY_ERROR)
                       || ((p1_carry == CARRY_NONE)
                           && (PA_W'(p1_region) >= regs_own_config_i.limit));
      end

      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (p2_valid_q && (p2_slot_q == SLOT_W'(i))) begin
          desc_old_q[i] <= p2_old_q;
          if (p2_desc_found) begin
            carried_old_q[i] <= 1'b1;
          end
        end else if (resp_take && (slot_state_q[i] == SLOT_WAIT_READ)
                     && (slot_read_q[i] == resp_read)) begin
          carried_old_q[i] <= read_older_q[resp_read][i] || (slot_word_level_q[i] && desc_old_q[i]);
        end
      end
    end
  end

  // No answer names no enclave from old data: a word from the cache gives an owned entry, and
  // so do a descriptor from the cache and data carried from an old read
  nameless_word_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_respond && !p2_drop && (p2_step == STEP_WORD) |-> p2_found.owned);

  nameless_answer_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_respond && !p2_drop && (p2_step != STEP_WORD) && p2_old_q && !p2_exempt_q
      |-> p2_entry_q.owned);

  // A check sent again reads only data that is fresh for it, so it never goes back and makes
  // at most two reads; a check goes back at most once
  logic resent_old;

  always_comb begin
    resent_old = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (resp_take && (slot_state_q[i] == SLOT_WAIT_READ) && (slot_read_q[i] == resp_read)
          && (slot_pass_q[i] == PASS_RESENT)
          && (read_older_q[resp_read][i] || (slot_word_level_q[i] && desc_old_q[i]))) begin
        resent_old = 1'b1;
      end
    end
  end

  resent_reads_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resent_old);

  back_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_back & slot_fresh_only_q) == '0);

  logic unused_fields;
  assign unused_fields = ^{ptw_own_req_i, axi_own_resp_i, regs_own_config_i, p2_found, p2_entry_q};

endmodule

// The stage's carry and step are enums of the design, so they are connected by name
bind pgo_own pgo_own_checker u_own_checker (
    .*,
    .p1_carry(p1_carry_q),
    .p2_step (p2_step_q)
);
