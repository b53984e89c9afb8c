// Assertions on the walk caches

module pgo_pwc_checker
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ptw_pwc_lookup_valid_i,
    input pwc_lookup_t ptw_pwc_lookup_i,
    input logic        pwc_ptw_resp_valid_o,
    input pwc_resp_t   pwc_ptw_resp_o,
    input logic        ptw_pwc_s1_fill_valid_i,
    input logic        ptw_pwc_g_fill_valid_i,
    input logic        epoch_bump_valid_i,
    input logic        sdn_inval_taken_i,
    input inval_t      sdn_inval_i,

    // Internal state
    input logic [PWC_S1_ENTRIES-1:0] s1_valid_q,
    input pwc_s1_entry_t [PWC_S1_ENTRIES-1:0] s1_entry_q,
    input logic [PWC_G_ENTRIES-1:0] g_valid_q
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

  // Nothing is filled in a cycle that makes walks stale
  no_stale_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i || sdn_inval_taken_i |-> !ptw_pwc_s1_fill_valid_i && !ptw_pwc_g_fill_valid_i);

  // A bump empties both caches
  bump_flushes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_bump_valid_i |=> (s1_valid_q == '0) && (g_valid_q == '0));

  // hfence.gvma of every VMID leaves no guest entry
  logic [PWC_S1_ENTRIES-1:0] s1_guest;

  always_comb begin
    for (int unsigned e = 0; e < PWC_S1_ENTRIES; e++) begin
      s1_guest[e] = s1_valid_q[e] && s1_entry_q[e].virt;
    end
  end

  gvma_all_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdn_inval_taken_i && sdn_inval_i.g_stage && !sdn_inval_i.vmid_valid
    |=> (s1_guest == '0) && (g_valid_q == '0));

  // Stage-1 entries point to tables below the root
  s1_level_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwc_ptw_resp_valid_o && pwc_ptw_resp_o.hit |-> pwc_ptw_resp_o.level != 2'd3);

  logic unused_fields;

  assign unused_fields = ^{ptw_pwc_lookup_i, sdn_inval_i, s1_entry_q, pwc_ptw_resp_o};

endmodule

bind pgo_pwc pgo_pwc_checker u_pwc_checker (.*);
