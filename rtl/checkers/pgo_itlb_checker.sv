// Port rules of the instruction TLB

module pgo_itlb_checker
  import pgo_pkg::*;
(
    // Only some fields of the structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk_i,
    input logic        rst_ni,
    input logic        core_fetch_valid_i,
    input logic        core_fetch_ready_o,
    input xlate_req_t  core_fetch_req_i,
    input logic        core_fetch_resp_valid_o,
    input xlate_resp_t core_fetch_resp_o,
    input logic        itlb_l2_req_valid_o,
    input l2_req_t     itlb_l2_req_o,
    input logic        itlb_fault_log_valid_o,
    input log_record_t itlb_fault_log_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A request taken in one cycle owns the response register in the next
  a_hit_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_fetch_valid_i && core_fetch_ready_o
    |=> !core_fetch_resp_valid_o || (core_fetch_resp_o.tag == $past(
      core_fetch_req_i.tag
  )));

  // Ready is low in the cycle before every answer to a missed request
  a_ready_before_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_fetch_ready_o && !core_fetch_valid_i |=> !core_fetch_resp_valid_o);

  a_request_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itlb_l2_req_valid_o |-> !itlb_l2_req_o.dtlb && (itlb_l2_req_o.slot < L1_SLOT_W'(ITLB_SLOTS)));

  a_fault_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_fetch_resp_valid_o && core_fetch_resp_o.fault
    |-> (core_fetch_resp_o.cause == CAUSE_FETCH_ACCESS) || (core_fetch_resp_o.cause == CAUSE_FETCH_PAGE)
        || (core_fetch_resp_o.cause == CAUSE_FETCH_GUEST_PAGE));

  a_log_exec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itlb_fault_log_valid_o |-> (itlb_fault_log_o.access == ACCESS_EXEC));

endmodule

bind pgo_itlb pgo_itlb_checker u_itlb_checker (.*);
