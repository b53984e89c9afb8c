// Assertions on the ownership checker, including the stale rules and the bump wait

module pgo_own_checker
  import pgo_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned READS = OWN_READS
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
    input logic        epoch_hold_i,
    input logic        own_epoch_busy_o,

    // Internal state
    input logic                          stale,
    input logic                          fill_valid,
    input logic                          p1_valid_q,
    input logic                          p1_redo_q,
    input logic                          p2_valid_q,
    input logic                          p2_redo_q,
    input logic                          p2_live,
    input logic                          merge_any,
    input logic [$clog2(READS)-1:0]      merge_read,
    input logic [        READS-1:0]      read_valid_q,
    input logic [        READS-1:0]      read_stale_q,
    input logic [        SLOTS-1:0][2:0] slot_state_q,
    input logic [        SLOTS-1:0][1:0] slot_carry_q
);

  localparam int unsigned TAGS = 1 << READ_TAG_W;
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_PIPE = 3'd1;
  localparam logic [1:0] CARRY_NONE = 2'd0;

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
  logic slots_free;

  always_comb begin
    slots_free = 1'b1;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (slot_state_q[i] != SLOT_FREE) begin
        slots_free = 1'b0;
      end
    end
  end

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

  disabled_is_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_ptw_resp_valid_o && $past(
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

  // Stale data neither fills the cache nor answers a check
  fill_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> !stale && !read_stale_q[axi_own_resp_i.tag[$clog2(
      READS
  )-1:0]]);

  no_answer_after_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |=> !own_ptw_resp_valid_o);

  stale_clears_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |=> slots_clean);

  stale_redoes_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stale |=> (!p1_valid_q || p1_redo_q) && (!p2_valid_q || p2_redo_q));

  // Bump wait: no check starts under the hold, busy covers every check and read open at the
  // ports, and nothing is in flight when a bump takes effect
  hold_blocks_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_hold_i |-> !own_ptw_req_ready_o);

  idle_when_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !own_epoch_busy_o |-> (check_open_q == '0) && (read_open_q == '0) && (read_valid_q == '0));

  bump_nothing_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i |-> (check_open_q == '0) && (read_open_q == '0) && (read_valid_q == '0)
      && !p1_valid_q && !p2_valid_q && !own_ptw_resp_valid_o && slots_free);

  no_merge_on_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_live && merge_any |-> read_valid_q[merge_read] && !read_stale_q[merge_read]);

  logic unused_fields;
  assign unused_fields = ^{ptw_own_req_i, axi_own_resp_i, regs_own_config_i};

endmodule

bind pgo_own pgo_own_checker u_own_checker (.*);
