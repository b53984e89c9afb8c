// Port rules of the data TLB

module pgo_dtlb_checker
  import pgo_pkg::*;
(
    // Only some fields of the structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk_i,
    input logic              rst_ni,
    input logic              core_load_valid_i,
    input logic              core_load_ready_o,
    input xlate_req_t        core_load_req_i,
    input logic              core_load_resp_valid_o,
    input xlate_resp_t       core_load_resp_o,
    input logic              core_store_valid_i,
    input logic              core_store_ready_o,
    input xlate_req_t        core_store_req_i,
    input logic              core_store_resp_valid_o,
    input xlate_resp_t       core_store_resp_o,
    input logic        [1:0] dtlb_l2_req_valid_o,
    input l2_req_t     [1:0] dtlb_l2_req_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A request taken in one cycle owns the response register in the next
  a_load_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_load_valid_i && core_load_ready_o
    |=> !core_load_resp_valid_o || (core_load_resp_o.tag == $past(
      core_load_req_i.tag
  )));

  a_store_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_store_valid_i && core_store_ready_o
    |=> !core_store_resp_valid_o || (core_store_resp_o.tag == $past(
      core_store_req_i.tag
  )));

  // Ready is low in the cycle before every answer to a missed request
  a_load_ready_before_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_load_ready_o && !core_load_valid_i |=> !core_load_resp_valid_o);

  a_store_ready_before_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_store_ready_o && !core_store_valid_i |=> !core_store_resp_valid_o);

  // Both channels never carry the same slot
  a_channels_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&dtlb_l2_req_valid_o) |-> (dtlb_l2_req_o[0].slot != dtlb_l2_req_o[1].slot));

  for (genvar k = 0; k < 2; k++) begin : g_channel
    a_request_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dtlb_l2_req_valid_o[k] |-> dtlb_l2_req_o[k].dtlb
                                 && (dtlb_l2_req_o[k].slot < L1_SLOT_W'(DTLB_SLOTS)));
  end

endmodule

bind pgo_dtlb pgo_dtlb_checker u_dtlb_checker (.*);
