// Assertions on the walk caches

module pgo_pwc_checker
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ptw_pwc_lookup_valid_i,
    input logic        ptw_pwc_s1_fill_valid_i,
    input logic        ptw_pwc_s1_fill_drop_i,
    input logic        ptw_pwc_g_fill_valid_i,
    input logic        ptw_pwc_g_fill_drop_i,
    input pwc_lookup_t ptw_pwc_lookup_i,
    input logic        pwc_ptw_resp_valid_o,
    input pwc_resp_t   pwc_ptw_resp_o,
    input logic        epoch_bump_valid_i,
    input bump_t       epoch_bump_i,
    input logic        sdn_inval_taken_i,
    input inval_t      sdn_inval_i,

    // Internal state
    input logic [PWC_S1_ENTRIES-1:0] s1_valid_q,
    input pwc_s1_entry_t [PWC_S1_ENTRIES-1:0] s1_entry_q,
    input logic [PWC_G_ENTRIES-1:0] g_valid_q,
    input pwc_g_entry_t [PWC_G_ENTRIES-1:0] g_entry_q,
    input logic [$clog2(PWC_S1_ENTRIES)-1:0] s1_victim,
    input logic [$clog2(PWC_G_ENTRIES)-1:0] g_victim
);

  // Every lookup is answered two cycles later, to the walker that asked
  lookup_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_pwc_lookup_valid_i |-> ##2 pwc_ptw_resp_valid_o
                                   && (pwc_ptw_resp_o.walker == $past(
      ptw_pwc_lookup_i.walker, 2
  )));

  answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwc_ptw_resp_valid_o |-> $past(
      ptw_pwc_lookup_valid_i, 2
  ));

  // The fill of a stale walk takes its victim's place and leaves it invalid
  s1_dropped_fill_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_pwc_s1_fill_valid_i && ptw_pwc_s1_fill_drop_i |=> !s1_valid_q[$past(
      s1_victim
  )]);

  g_dropped_fill_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptw_pwc_g_fill_valid_i && ptw_pwc_g_fill_drop_i |=> !g_valid_q[$past(
      g_victim
  )]);

  // A stage-1 entry leaves only by an invalidation, by a bump of its requester, or as
  // the victim of a dropped fill
  logic                      bump_taken;
  logic                      s1_keep_q;
  logic                      g_keep_q;
  logic [PWC_S1_ENTRIES-1:0] s1_valid_last_q;
  logic [ PWC_G_ENTRIES-1:0] g_valid_last_q;

  assign bump_taken = epoch_bump_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_keep_q       <= 1'b0;
      g_keep_q        <= 1'b0;
      s1_valid_last_q <= '0;
      g_valid_last_q  <= '0;
    end else begin
      s1_keep_q <= !sdn_inval_taken_i && !bump_taken
                   && !(ptw_pwc_s1_fill_valid_i && ptw_pwc_s1_fill_drop_i);
      g_keep_q <= !sdn_inval_taken_i && !(ptw_pwc_g_fill_valid_i && ptw_pwc_g_fill_drop_i);
      s1_valid_last_q <= s1_valid_q;
      g_valid_last_q <= g_valid_q;
    end
  end

  s1_entries_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_keep_q |-> (s1_valid_last_q & ~s1_valid_q) == '0);

  g_entries_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g_keep_q |-> (g_valid_last_q & ~g_valid_q) == '0);

  // Last bump and invalidation, for the entries they must have cleared
  bump_t  bump_q;
  inval_t inval_q;

  always_ff @(posedge clk_i) begin
    bump_q  <= epoch_bump_i;
    inval_q <= sdn_inval_i;
  end

  // A bump leaves no stage-1 entry of its requester
  logic [PWC_S1_ENTRIES-1:0] s1_requester;

  always_comb begin
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      s1_requester[e] = s1_valid_q[e] && (s1_entry_q[e].enclave == bump_q.enclave);
    end
  end

  bump_clears_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bump_taken |=> s1_requester == '0);

  // hfence.gvma leaves no entry that depends on the G-stage of its VMID, stage-1 entries of
  // guests included, because those hold host pages of VS-stage tables
  logic [PWC_S1_ENTRIES-1:0] s1_guest;
  logic [ PWC_G_ENTRIES-1:0] g_vmid;

  always_comb begin
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      s1_guest[e] = s1_valid_q[e] && s1_entry_q[e].virt
                 && (!inval_q.vmid_valid || (s1_entry_q[e].vmid == inval_q.vmid));
    end
    for (int unsigned e = 0; e < PWC_G_ENTRIES; e++) begin
      g_vmid[e] = g_valid_q[e] && (!inval_q.vmid_valid || (g_entry_q[e].vmid == inval_q.vmid));
    end
  end

  gvma_clears_vmid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_inval_taken_i && sdn_inval_i.g_stage |=> (s1_guest == '0) && (g_vmid == '0));

  // Stage-1 entries point to tables below the root
  s1_level_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwc_ptw_resp_valid_o && pwc_ptw_resp_o.hit |-> pwc_ptw_resp_o.level != 2'd3);

  logic unused_fields;

  assign unused_fields = ^{ptw_pwc_lookup_i, inval_q, s1_entry_q, g_entry_q, pwc_ptw_resp_o};

endmodule

bind pgo_pwc pgo_pwc_checker u_pwc_checker (.*);
