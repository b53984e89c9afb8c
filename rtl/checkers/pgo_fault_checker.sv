// Assertions on the violation log writer

module pgo_fault_checker
  import pgo_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input log_status_t       fault_regs_status_o,
    input logic              fault_axi_write_valid_o,
    input logic              axi_fault_write_ready_i,
    input log_write_t        fault_axi_write_o,
    input logic              axi_fault_write_done_i,
    input logic              axi_fault_write_error_i,
    input logic        [2:0] queue_count_q,
    input logic              write_busy_q
);

  localparam int unsigned DEPTH = 4;

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !fault_axi_write_valid_o && (fault_regs_status_o.head == '0) &&
      (fault_regs_status_o.overflow == '0) && !fault_regs_status_o.write_error);

  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= 3'(DEPTH));

  write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_axi_write_valid_o && !axi_fault_write_ready_i |=> fault_axi_write_valid_o
      && $stable(
      fault_axi_write_o
  ));

  one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_axi_write_valid_o |-> write_busy_q);

  done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_fault_write_done_i |-> write_busy_q && !fault_axi_write_valid_o);

  record_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_axi_write_valid_o |-> (fault_axi_write_o.addr[4:0] == '0));

  head_moves_on_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_fault_write_done_i |=> $stable(
      fault_regs_status_o.head
  ));

  overflow_never_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> fault_regs_status_o.overflow >= $past(
      fault_regs_status_o.overflow
  ));

  error_follows_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_regs_status_o.write_error |-> $past(axi_fault_write_done_i && axi_fault_write_error_i));

endmodule

bind pgo_fault pgo_fault_checker u_fault_checker (.*);
