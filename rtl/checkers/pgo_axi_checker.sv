// Assertions on the AXI manager

module pgo_axi_checker
  import pgo_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  ptw_axi_read_valid_i,
    input logic                  axi_ptw_read_ready_o,
    input logic                  own_axi_read_valid_i,
    input logic                  axi_own_read_ready_o,
    input logic                  axi_ptw_resp_valid_o,
    input logic                  axi_own_resp_valid_o,
    input logic                  axi_fault_write_ready_o,
    input logic                  axi_fault_write_done_o,
    input logic                  axi_awvalid_o,
    input logic                  axi_awready_i,
    input logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    input logic [           7:0] axi_awlen_o,
    input logic                  axi_wvalid_o,
    input logic                  axi_wready_i,
    input logic [AXI_DATA_W-1:0] axi_wdata_o,
    input logic                  axi_wlast_o,
    input logic                  axi_bvalid_i,
    input logic                  axi_bready_o,
    input logic                  axi_arvalid_o,
    input logic                  axi_arready_i,
    input logic [  AXI_ID_W-1:0] axi_arid_o,
    input logic [AXI_ADDR_W-1:0] axi_araddr_o,
    input logic [AXI_USER_W-1:0] axi_aruser_o,
    input logic                  axi_rvalid_i,
    input logic                  axi_rready_o,
    input logic [  AXI_ID_W-1:0] axi_rid_i,
    input logic                  axi_rlast_i
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = axi_arvalid_o && axi_arready_i;
  assign r_fire  = axi_rvalid_i && axi_rready_o;
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign w_fire  = axi_wvalid_o && axi_wready_i;
  assign b_fire  = axi_bvalid_i && axi_bready_o;

  // IDs in use, from the address handshake to the response
  logic [IDS-1:0] id_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_used_q <= '0;
    end else begin
      for (int unsigned i = 0; i < IDS; i++) begin
        if (ar_fire && (axi_arid_o == AXI_ID_W'(i))) begin
          id_used_q[i] <= 1'b1;
        end else if (r_fire && (axi_rid_i == AXI_ID_W'(i))) begin
          id_used_q[i] <= 1'b0;
        end
      end
    end
  end

  // Log bursts outstanding
  logic [2:0] w_beats_q;
  logic       b_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q   <= '0;
      b_pending_q <= 1'b0;
    end else begin
      if (w_fire) begin
        w_beats_q <= axi_wlast_o ? '0 : w_beats_q + 1'b1;
      end
      if (aw_fire) begin
        b_pending_q <= 1'b1;
      end else if (b_fire) begin
        b_pending_q <= 1'b0;
      end
    end
  end

  // No valid and no ready in reset, once the reset has been seen by a clock edge
  reset_axi_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !axi_arvalid_o && !axi_awvalid_o && !axi_wvalid_o && !axi_rready_o && !axi_bready_o);

  reset_ports_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !axi_ptw_read_ready_o && !axi_own_read_ready_o && !axi_fault_write_ready_o &&
      !axi_ptw_resp_valid_o && !axi_own_resp_valid_o && !axi_fault_write_done_o);

  // ID pool
  ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !id_used_q[axi_arid_o]);

  r_id_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i |-> id_used_q[axi_rid_i]);

  r_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i |-> axi_rlast_i);

  rready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> axi_rready_o);

  // Each response reaches exactly one requester, once
  r_routed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |=> (axi_ptw_resp_valid_o != axi_own_resp_valid_o));

  resp_from_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_ptw_resp_valid_o || axi_own_resp_valid_o) |-> $past(
      r_fire
  ));

  // Requester handshakes
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(axi_ptw_read_ready_o && axi_own_read_ready_o && ptw_axi_read_valid_i && own_axi_read_valid_i));

  // Valid held until ready, payload stable
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_arid_o
  ) && $stable(
      axi_araddr_o
  ) && $stable(
      axi_aruser_o
  ));

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      axi_awaddr_o
  ));

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      axi_wdata_o
  ) && $stable(
      axi_wlast_o
  ));

  // Log bursts: four beats, one burst outstanding
  aw_four_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> (axi_awlen_o == 8'(LOG_BEATS - 1)));

  w_last_on_fourth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> (axi_wlast_o == (w_beats_q == 3'(LOG_BEATS - 1))));

  aw_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !b_pending_q);

  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> b_pending_q);

  write_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_fault_write_ready_o |-> !b_pending_q && !axi_awvalid_o && !axi_wvalid_o);

endmodule

bind pgo_axi pgo_axi_checker u_axi_checker (.*);
