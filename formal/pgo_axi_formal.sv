// Proof harness for the AXI manager: read IDs, response consumption and routing

module pgo_axi_formal
  import pgo_pkg::*;
(
    input logic clk_i,

    // Free inputs from the requesters and the memory
    input logic                  ptw_axi_read_valid_i,
    input read_req_t             ptw_axi_read_i,
    input logic                  own_axi_read_valid_i,
    input read_req_t             own_axi_read_i,
    input logic                  fault_axi_write_valid_i,
    input log_write_t            fault_axi_write_i,
    input logic                  axi_awready_i,
    input logic                  axi_wready_i,
    input logic                  axi_bvalid_i,
    input logic [  AXI_ID_W-1:0] axi_bid_i,
    input logic [           1:0] axi_bresp_i,
    input logic                  axi_arready_i,
    input logic                  axi_rvalid_i,
    input logic [  AXI_ID_W-1:0] axi_rid_i,
    input logic [AXI_DATA_W-1:0] axi_rdata_i,
    input logic [           1:0] axi_rresp_i
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Reset in the first cycle only
  logic rst_ni;
  // The proof starts from this value, so reset is held in the first cycle only.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET
  logic started_q = 1'b0;
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Design
  logic                  axi_ptw_read_ready_o;
  logic                  axi_ptw_resp_valid_o;
  read_resp_t            axi_ptw_resp_o;
  logic                  axi_own_read_ready_o;
  logic                  axi_own_resp_valid_o;
  read_resp_t            axi_own_resp_o;
  logic                  axi_fault_write_ready_o;
  logic                  axi_fault_write_done_o;
  logic                  axi_fault_write_error_o;
  logic                  axi_awvalid_o;
  logic [  AXI_ID_W-1:0] axi_awid_o;
  logic [AXI_ADDR_W-1:0] axi_awaddr_o;
  logic [           7:0] axi_awlen_o;
  logic [           2:0] axi_awsize_o;
  logic [           1:0] axi_awburst_o;
  logic                  axi_awlock_o;
  logic [           3:0] axi_awcache_o;
  logic [           2:0] axi_awprot_o;
  logic [           3:0] axi_awqos_o;
  logic [AXI_USER_W-1:0] axi_awuser_o;
  logic                  axi_wvalid_o;
  logic [AXI_DATA_W-1:0] axi_wdata_o;
  logic [           7:0] axi_wstrb_o;
  logic                  axi_wlast_o;
  logic                  axi_bready_o;
  logic                  axi_arvalid_o;
  logic [  AXI_ID_W-1:0] axi_arid_o;
  logic [AXI_ADDR_W-1:0] axi_araddr_o;
  logic [           7:0] axi_arlen_o;
  logic [           2:0] axi_arsize_o;
  logic [           1:0] axi_arburst_o;
  logic                  axi_arlock_o;
  logic [           3:0] axi_arcache_o;
  logic [           2:0] axi_arprot_o;
  logic [           3:0] axi_arqos_o;
  logic [AXI_USER_W-1:0] axi_aruser_o;
  logic                  axi_rready_o;

  pgo_axi u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ptw_axi_read_valid_i   (ptw_axi_read_valid_i),
      .axi_ptw_read_ready_o   (axi_ptw_read_ready_o),
      .ptw_axi_read_i         (ptw_axi_read_i),
      .axi_ptw_resp_valid_o   (axi_ptw_resp_valid_o),
      .axi_ptw_resp_o         (axi_ptw_resp_o),
      .own_axi_read_valid_i   (own_axi_read_valid_i),
      .axi_own_read_ready_o   (axi_own_read_ready_o),
      .own_axi_read_i         (own_axi_read_i),
      .axi_own_resp_valid_o   (axi_own_resp_valid_o),
      .axi_own_resp_o         (axi_own_resp_o),
      .fault_axi_write_valid_i(fault_axi_write_valid_i),
      .axi_fault_write_ready_o(axi_fault_write_ready_o),
      .fault_axi_write_i      (fault_axi_write_i),
      .axi_fault_write_done_o (axi_fault_write_done_o),
      .axi_fault_write_error_o(axi_fault_write_error_o),
      .axi_awvalid_o          (axi_awvalid_o),
      .axi_awready_i          (axi_awready_i),
      .axi_awid_o             (axi_awid_o),
      .axi_awaddr_o           (axi_awaddr_o),
      .axi_awlen_o            (axi_awlen_o),
      .axi_awsize_o           (axi_awsize_o),
      .axi_awburst_o          (axi_awburst_o),
      .axi_awlock_o           (axi_awlock_o),
      .axi_awcache_o          (axi_awcache_o),
      .axi_awprot_o           (axi_awprot_o),
      .axi_awqos_o            (axi_awqos_o),
      .axi_awuser_o           (axi_awuser_o),
      .axi_wvalid_o           (axi_wvalid_o),
      .axi_wready_i           (axi_wready_i),
      .axi_wdata_o            (axi_wdata_o),
      .axi_wstrb_o            (axi_wstrb_o),
      .axi_wlast_o            (axi_wlast_o),
      .axi_bvalid_i           (axi_bvalid_i),
      .axi_bready_o           (axi_bready_o),
      .axi_bid_i              (axi_bid_i),
      .axi_bresp_i            (axi_bresp_i),
      .axi_arvalid_o          (axi_arvalid_o),
      .axi_arready_i          (axi_arready_i),
      .axi_arid_o             (axi_arid_o),
      .axi_araddr_o           (axi_araddr_o),
      .axi_arlen_o            (axi_arlen_o),
      .axi_arsize_o           (axi_arsize_o),
      .axi_arburst_o          (axi_arburst_o),
      .axi_arlock_o           (axi_arlock_o),
      .axi_arcache_o          (axi_arcache_o),
      .axi_arprot_o           (axi_arprot_o),
      .axi_arqos_o            (axi_arqos_o),
      .axi_aruser_o           (axi_aruser_o),
      .axi_rvalid_i           (axi_rvalid_i),
      .axi_rready_o           (axi_rready_o),
      .axi_rid_i              (axi_rid_i),
      .axi_rdata_i            (axi_rdata_i),
      .axi_rresp_i            (axi_rresp_i),
      .axi_rlast_i            (1'b1)
  );

  // Handshakes
  logic ptw_take;
  logic own_take;
  logic ar_fire;
  logic r_fire;

  assign ptw_take = ptw_axi_read_valid_i && axi_ptw_read_ready_o;
  assign own_take = own_axi_read_valid_i && axi_own_read_ready_o;
  assign ar_fire  = axi_arvalid_o && axi_arready_i;
  assign r_fire   = axi_rvalid_i && axi_rready_o;

  // Reference: the read taken from a requester and not yet on AR, then one record per ID
  logic                  held_valid_q;
  logic                  held_own_q;
  logic [READ_TAG_W-1:0] held_tag_q;
  logic [       IDS-1:0] id_open_q;
  logic [       IDS-1:0] id_own_q;
  logic [IDS-1:0][READ_TAG_W-1:0] id_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      id_open_q    <= '0;
    end else begin
      if (ptw_take || own_take) begin
        held_valid_q <= 1'b1;
        held_own_q   <= own_take;
        held_tag_q   <= own_take ? own_axi_read_i.tag : ptw_axi_read_i.tag;
      end else if (ar_fire) begin
        held_valid_q <= 1'b0;
      end
      for (int unsigned i = 0; i < IDS; i++) begin
        if (ar_fire && (axi_arid_o == AXI_ID_W'(i))) begin
          id_open_q[i] <= 1'b1;
          id_own_q[i]  <= held_own_q;
          id_tag_q[i]  <= held_tag_q;
        end else if (r_fire && (axi_rid_i == AXI_ID_W'(i))) begin
          id_open_q[i] <= 1'b0;
        end
      end
    end
  end

  // The response seen last cycle and where it must go
  logic                  r_fire_q;
  logic                  r_own_q;
  logic [READ_TAG_W-1:0] r_tag_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic                  r_error_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_fire_q <= 1'b0;
    end else begin
      r_fire_q  <= r_fire;
      r_own_q   <= id_own_q[axi_rid_i];
      r_tag_q   <= id_tag_q[axi_rid_i];
      r_data_q  <= axi_rdata_i;
      r_error_q <= axi_rresp_i[1];
    end
  end

  // Memory: a read response only on an ID in use, a write response only after the burst
  logic b_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_open_q <= 1'b0;
    end else if (axi_awvalid_o && axi_awready_i) begin
      b_open_q <= 1'b1;
    end else if (axi_bvalid_i && axi_bready_o) begin
      b_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!axi_rvalid_i || id_open_q[axi_rid_i]);
      assume (!axi_bvalid_i || b_open_q);
    end
  end

  // An ID is never issued while it is in use
  always_comb begin
    if (rst_ni && ar_fire) begin
      ar_id_free : assert (!id_open_q[axi_arid_o]);
    end
  end

  // An AR always carries a read taken from a requester
  always_comb begin
    if (rst_ni && axi_arvalid_o) begin
      ar_has_read : assert (held_valid_q);
    end
  end

  // Every response is taken, since RREADY stays high out of reset
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      r_always_ready : assert (axi_rready_o || !$past(rst_ni));
    end
  end

  // Each response reaches the requester that issued its ID, exactly once, with its tag and data
  always_comb begin
    if (rst_ni) begin
      resp_once : assert (!(axi_ptw_resp_valid_o && axi_own_resp_valid_o));
      resp_from_r : assert ((axi_ptw_resp_valid_o || axi_own_resp_valid_o) == r_fire_q);
      if (r_fire_q) begin
        resp_routed : assert (axi_own_resp_valid_o == r_own_q);
        resp_tag : assert ((r_own_q ? axi_own_resp_o.tag : axi_ptw_resp_o.tag) == r_tag_q);
        resp_data : assert ((r_own_q ? axi_own_resp_o.data : axi_ptw_resp_o.data) == r_data_q);
        resp_error : assert ((r_own_q ? axi_own_resp_o.error : axi_ptw_resp_o.error) == r_error_q);
      end
    end
  end

  // Write side is not under proof here
  logic unused_outputs;
  assign unused_outputs = ^{axi_fault_write_ready_o, axi_fault_write_done_o, axi_fault_write_error_o,
                            axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o,
                            axi_awlock_o, axi_awcache_o, axi_awprot_o, axi_awqos_o, axi_awuser_o,
                            axi_wdata_o, axi_wstrb_o, axi_wlast_o, axi_araddr_o, axi_arlen_o,
                            axi_arsize_o, axi_arburst_o, axi_arlock_o, axi_arcache_o, axi_arprot_o,
                            axi_arqos_o, axi_aruser_o, axi_wvalid_o};

endmodule
