// Testbench top of the walker: pgo_ptw with its structured ports as plain vectors

module pgo_ptw_tb
  import pgo_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          l2_ptw_walk_valid_i,
    output logic                          ptw_l2_walk_ready_o,
    input  logic [ $bits(walk_req_t)-1:0] l2_ptw_walk_req_i,
    output logic                          ptw_l2_walk_valid_o,
    output logic [$bits(walk_resp_t)-1:0] ptw_l2_walk_resp_o,
    output logic                          ptw_own_req_valid_o,
    input  logic                          own_ptw_req_ready_i,
    output logic [  $bits(own_req_t)-1:0] ptw_own_req_o,
    input  logic                          own_ptw_resp_valid_i,
    input  logic [ $bits(own_resp_t)-1:0] own_ptw_resp_i,
    output logic                          ptw_axi_read_valid_o,
    input  logic                          axi_ptw_read_ready_i,
    output logic [ $bits(read_req_t)-1:0] ptw_axi_read_o,
    input  logic                          axi_ptw_resp_valid_i,
    input  logic [$bits(read_resp_t)-1:0] axi_ptw_resp_i,
    input  logic                          epoch_bump_valid_i,
    input  logic [     $bits(bump_t)-1:0] epoch_bump_i,
    input  logic                          sdn_inval_valid_i,
    input  logic [    $bits(inval_t)-1:0] sdn_inval_i,
    input  logic                          l2_sdn_inval_ready_i
);

  walk_resp_t walk_resp;
  own_req_t   own_req;
  read_req_t  read_req;

  pgo_ptw u_ptw (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .l2_ptw_walk_valid_i (l2_ptw_walk_valid_i),
      .ptw_l2_walk_ready_o (ptw_l2_walk_ready_o),
      .l2_ptw_walk_req_i   (walk_req_t'(l2_ptw_walk_req_i)),
      .ptw_l2_walk_valid_o (ptw_l2_walk_valid_o),
      .ptw_l2_walk_resp_o  (walk_resp),
      .ptw_own_req_valid_o (ptw_own_req_valid_o),
      .own_ptw_req_ready_i (own_ptw_req_ready_i),
      .ptw_own_req_o       (own_req),
      .own_ptw_resp_valid_i(own_ptw_resp_valid_i),
      .own_ptw_resp_i      (own_resp_t'(own_ptw_resp_i)),
      .ptw_axi_read_valid_o(ptw_axi_read_valid_o),
      .axi_ptw_read_ready_i(axi_ptw_read_ready_i),
      .ptw_axi_read_o      (read_req),
      .axi_ptw_resp_valid_i(axi_ptw_resp_valid_i),
      .axi_ptw_resp_i      (read_resp_t'(axi_ptw_resp_i)),
      .epoch_bump_valid_i  (epoch_bump_valid_i),
      .epoch_bump_i        (bump_t'(epoch_bump_i)),
      .sdn_inval_valid_i   (sdn_inval_valid_i),
      .sdn_inval_i         (inval_t'(sdn_inval_i)),
      .l2_sdn_inval_ready_i(l2_sdn_inval_ready_i),
      .ptw_epoch_busy_o    ()
  );

  assign ptw_l2_walk_resp_o = walk_resp;
  assign ptw_own_req_o      = own_req;
  assign ptw_axi_read_o     = read_req;

endmodule
