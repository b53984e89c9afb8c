// Four Poggio-MMU instances on one shootdown ring, with flat ports for the cocotb testbench

module pgo_tb_ring
  import pgo_pkg::*;
#(
  parameter int unsigned NODES = 4,
  localparam int unsigned REQ_W = $bits(xlate_req_t),
  localparam int unsigned RESP_W = $bits(xlate_resp_t),
  localparam int unsigned TAG_W = $bits(epoch_tag_t),
  localparam int unsigned RETIRE_W = 3 * TAG_W,
  localparam int unsigned FENCE_W = $bits(fence_req_t),
  localparam int unsigned CSR_W = $bits(csr_write_t),
  localparam int unsigned RING_W = $bits(ring_msg_t),
  localparam int unsigned TB_CONTROL_W = 10,
  localparam int unsigned TB_STATUS_W = 11,
  localparam int unsigned TB_WIDTH_FIELD_W = 16,
  localparam int unsigned TB_WIDTHS_W = 8 * TB_WIDTH_FIELD_W,
  localparam int unsigned TB_SIZES_W = 11 * TB_WIDTH_FIELD_W
) (
  input  logic                          clk_i,

  // Per instance: reset, quiesce, request valids, retire valids, fence valid, CSR valid
  input  logic [NODES*TB_CONTROL_W-1:0] tb_control_i,
  input  logic [NODES*REQ_W-1:0]        tb_fetch_req_i,
  input  logic [NODES*REQ_W-1:0]        tb_load_req_i,
  input  logic [NODES*REQ_W-1:0]        tb_store_req_i,
  input  logic [NODES*RETIRE_W-1:0]     tb_retire_tag_i,
  input  logic [NODES*FENCE_W-1:0]      tb_fence_req_i,
  input  logic [NODES*CSR_W-1:0]        tb_csr_write_i,

  // Per instance: readies, response valids, fence handshakes, interrupt, AXI read handshakes
  output logic [NODES*TB_STATUS_W-1:0]  tb_status_o,
  output logic [NODES*RESP_W-1:0]       tb_fetch_resp_o,
  output logic [NODES*RESP_W-1:0]       tb_load_resp_o,
  output logic [NODES*RESP_W-1:0]       tb_store_resp_o,
  output logic [NODES*ENCLAVE_W-1:0]    tb_enclave_o,
  output logic [NODES*RING_W-1:0]       tb_ring_o,
  output logic [TB_WIDTHS_W-1:0]        tb_widths_o,
  output logic [TB_SIZES_W-1:0]         tb_sizes_o,

  // Monitor port of instance 0
  input  logic                          apb0_psel,
  input  logic                          apb0_penable,
  input  logic                          apb0_pwrite,
  input  logic [APB_ADDR_W-1:0]         apb0_paddr,
  input  logic [APB_DATA_W-1:0]         apb0_pwdata,
  input  logic [3:0]                    apb0_pstrb,
  input  logic [2:0]                    apb0_pprot,
  output logic [APB_DATA_W-1:0]         apb0_prdata,
  output logic                          apb0_pready,
  output logic                          apb0_pslverr,

  // Monitor port of instance 1
  input  logic                          apb1_psel,
  input  logic                          apb1_penable,
  input  logic                          apb1_pwrite,
  input  logic [APB_ADDR_W-1:0]         apb1_paddr,
  input  logic [APB_DATA_W-1:0]         apb1_pwdata,
  input  logic [3:0]                    apb1_pstrb,
  input  logic [2:0]                    apb1_pprot,
  output logic [APB_DATA_W-1:0]         apb1_prdata,
  output logic                          apb1_pready,
  output logic                          apb1_pslverr,

  // Monitor port of instance 2
  input  logic                          apb2_psel,
  input  logic                          apb2_penable,
  input  logic                          apb2_pwrite,
  input  logic [APB_ADDR_W-1:0]         apb2_paddr,
  input  logic [APB_DATA_W-1:0]         apb2_pwdata,
  input  logic [3:0]                    apb2_pstrb,
  input  logic [2:0]                    apb2_pprot,
  output logic [APB_DATA_W-1:0]         apb2_prdata,
  output logic                          apb2_pready,
  output logic                          apb2_pslverr,

  // Monitor port of instance 3
  input  logic                          apb3_psel,
  input  logic                          apb3_penable,
  input  logic                          apb3_pwrite,
  input  logic [APB_ADDR_W-1:0]         apb3_paddr,
  input  logic [APB_DATA_W-1:0]         apb3_pwdata,
  input  logic [3:0]                    apb3_pstrb,
  input  logic [2:0]                    apb3_pprot,
  output logic [APB_DATA_W-1:0]         apb3_prdata,
  output logic                          apb3_pready,
  output logic                          apb3_pslverr,

  // Memory port of instance 0
  output logic                          axi0_aresetn,
  output logic                          axi0_awvalid,
  input  logic                          axi0_awready,
  output logic [AXI_ID_W-1:0]           axi0_awid,
  output logic [AXI_ADDR_W-1:0]         axi0_awaddr,
  output logic [7:0]                    axi0_awlen,
  output logic [2:0]                    axi0_awsize,
  output logic [1:0]                    axi0_awburst,
  output logic                          axi0_awlock,
  output logic [3:0]                    axi0_awcache,
  output logic [2:0]                    axi0_awprot,
  output logic [3:0]                    axi0_awqos,
  output logic [AXI_USER_W-1:0]         axi0_awuser,
  output logic                          axi0_wvalid,
  input  logic                          axi0_wready,
  output logic [AXI_DATA_W-1:0]         axi0_wdata,
  output logic [7:0]                    axi0_wstrb,
  output logic                          axi0_wlast,
  input  logic                          axi0_bvalid,
  output logic                          axi0_bready,
  input  logic [AXI_ID_W-1:0]           axi0_bid,
  input  logic [1:0]                    axi0_bresp,
  output logic                          axi0_arvalid,
  input  logic                          axi0_arready,
  output logic [AXI_ID_W-1:0]           axi0_arid,
  output logic [AXI_ADDR_W-1:0]         axi0_araddr,
  output logic [7:0]                    axi0_arlen,
  output logic [2:0]                    axi0_arsize,
  output logic [1:0]                    axi0_arburst,
  output logic                          axi0_arlock,
  output logic [3:0]                    axi0_arcache,
  output logic [2:0]                    axi0_arprot,
  output logic [3:0]                    axi0_arqos,
  output logic [AXI_USER_W-1:0]         axi0_aruser,
  input  logic                          axi0_rvalid,
  output logic                          axi0_rready,
  input  logic [AXI_ID_W-1:0]           axi0_rid,
  input  logic [AXI_DATA_W-1:0]         axi0_rdata,
  input  logic [1:0]                    axi0_rresp,
  input  logic                          axi0_rlast,

  // Memory port of instance 1
  output logic                          axi1_aresetn,
  output logic                          axi1_awvalid,
  input  logic                          axi1_awready,
  output logic [AXI_ID_W-1:0]           axi1_awid,
  output logic [AXI_ADDR_W-1:0]         axi1_awaddr,
  output logic [7:0]                    axi1_awlen,
  output logic [2:0]                    axi1_awsize,
  output logic [1:0]                    axi1_awburst,
  output logic                          axi1_awlock,
  output logic [3:0]                    axi1_awcache,
  output logic [2:0]                    axi1_awprot,
  output logic [3:0]                    axi1_awqos,
  output logic [AXI_USER_W-1:0]         axi1_awuser,
  output logic                          axi1_wvalid,
  input  logic                          axi1_wready,
  output logic [AXI_DATA_W-1:0]         axi1_wdata,
  output logic [7:0]                    axi1_wstrb,
  output logic                          axi1_wlast,
  input  logic                          axi1_bvalid,
  output logic                          axi1_bready,
  input  logic [AXI_ID_W-1:0]           axi1_bid,
  input  logic [1:0]                    axi1_bresp,
  output logic                          axi1_arvalid,
  input  logic                          axi1_arready,
  output logic [AXI_ID_W-1:0]           axi1_arid,
  output logic [AXI_ADDR_W-1:0]         axi1_araddr,
  output logic [7:0]                    axi1_arlen,
  output logic [2:0]                    axi1_arsize,
  output logic [1:0]                    axi1_arburst,
  output logic                          axi1_arlock,
  output logic [3:0]                    axi1_arcache,
  output logic [2:0]                    axi1_arprot,
  output logic [3:0]                    axi1_arqos,
  output logic [AXI_USER_W-1:0]         axi1_aruser,
  input  logic                          axi1_rvalid,
  output logic                          axi1_rready,
  input  logic [AXI_ID_W-1:0]           axi1_rid,
  input  logic [AXI_DATA_W-1:0]         axi1_rdata,
  input  logic [1:0]                    axi1_rresp,
  input  logic                          axi1_rlast,

  // Memory port of instance 2
  output logic                          axi2_aresetn,
  output logic                          axi2_awvalid,
  input  logic                          axi2_awready,
  output logic [AXI_ID_W-1:0]           axi2_awid,
  output logic [AXI_ADDR_W-1:0]         axi2_awaddr,
  output logic [7:0]                    axi2_awlen,
  output logic [2:0]                    axi2_awsize,
  output logic [1:0]                    axi2_awburst,
  output logic                          axi2_awlock,
  output logic [3:0]                    axi2_awcache,
  output logic [2:0]                    axi2_awprot,
  output logic [3:0]                    axi2_awqos,
  output logic [AXI_USER_W-1:0]         axi2_awuser,
  output logic                          axi2_wvalid,
  input  logic                          axi2_wready,
  output logic [AXI_DATA_W-1:0]         axi2_wdata,
  output logic [7:0]                    axi2_wstrb,
  output logic                          axi2_wlast,
  input  logic                          axi2_bvalid,
  output logic                          axi2_bready,
  input  logic [AXI_ID_W-1:0]           axi2_bid,
  input  logic [1:0]                    axi2_bresp,
  output logic                          axi2_arvalid,
  input  logic                          axi2_arready,
  output logic [AXI_ID_W-1:0]           axi2_arid,
  output logic [AXI_ADDR_W-1:0]         axi2_araddr,
  output logic [7:0]                    axi2_arlen,
  output logic [2:0]                    axi2_arsize,
  output logic [1:0]                    axi2_arburst,
  output logic                          axi2_arlock,
  output logic [3:0]                    axi2_arcache,
  output logic [2:0]                    axi2_arprot,
  output logic [3:0]                    axi2_arqos,
  output logic [AXI_USER_W-1:0]         axi2_aruser,
  input  logic                          axi2_rvalid,
  output logic                          axi2_rready,
  input  logic [AXI_ID_W-1:0]           axi2_rid,
  input  logic [AXI_DATA_W-1:0]         axi2_rdata,
  input  logic [1:0]                    axi2_rresp,
  input  logic                          axi2_rlast,

  // Memory port of instance 3
  output logic                          axi3_aresetn,
  output logic                          axi3_awvalid,
  input  logic                          axi3_awready,
  output logic [AXI_ID_W-1:0]           axi3_awid,
  output logic [AXI_ADDR_W-1:0]         axi3_awaddr,
  output logic [7:0]                    axi3_awlen,
  output logic [2:0]                    axi3_awsize,
  output logic [1:0]                    axi3_awburst,
  output logic                          axi3_awlock,
  output logic [3:0]                    axi3_awcache,
  output logic [2:0]                    axi3_awprot,
  output logic [3:0]                    axi3_awqos,
  output logic [AXI_USER_W-1:0]         axi3_awuser,
  output logic                          axi3_wvalid,
  input  logic                          axi3_wready,
  output logic [AXI_DATA_W-1:0]         axi3_wdata,
  output logic [7:0]                    axi3_wstrb,
  output logic                          axi3_wlast,
  input  logic                          axi3_bvalid,
  output logic                          axi3_bready,
  input  logic [AXI_ID_W-1:0]           axi3_bid,
  input  logic [1:0]                    axi3_bresp,
  output logic                          axi3_arvalid,
  input  logic                          axi3_arready,
  output logic [AXI_ID_W-1:0]           axi3_arid,
  output logic [AXI_ADDR_W-1:0]         axi3_araddr,
  output logic [7:0]                    axi3_arlen,
  output logic [2:0]                    axi3_arsize,
  output logic [1:0]                    axi3_arburst,
  output logic                          axi3_arlock,
  output logic [3:0]                    axi3_arcache,
  output logic [2:0]                    axi3_arprot,
  output logic [3:0]                    axi3_arqos,
  output logic [AXI_USER_W-1:0]         axi3_aruser,
  input  logic                          axi3_rvalid,
  output logic                          axi3_rready,
  input  logic [AXI_ID_W-1:0]           axi3_rid,
  input  logic [AXI_DATA_W-1:0]         axi3_rdata,
  input  logic [1:0]                    axi3_rresp,
  input  logic                          axi3_rlast
);

  // Control bits of one instance
  localparam int unsigned CONTROL_RESET_N = 0;
  localparam int unsigned CONTROL_QUIESCE = 1;
  localparam int unsigned CONTROL_FETCH_VALID = 2;
  localparam int unsigned CONTROL_LOAD_VALID = 3;
  localparam int unsigned CONTROL_STORE_VALID = 4;
  localparam int unsigned CONTROL_RETIRE_VALID = 5;
  localparam int unsigned CONTROL_FENCE_VALID = 8;
  localparam int unsigned CONTROL_CSR_VALID = 9;

  // Widths for the testbench to check its field tables against
  assign tb_widths_o = {
    TB_WIDTH_FIELD_W'(REQ_W),
    TB_WIDTH_FIELD_W'(RESP_W),
    TB_WIDTH_FIELD_W'(TAG_W),
    TB_WIDTH_FIELD_W'(FENCE_W),
    TB_WIDTH_FIELD_W'(CSR_W),
    TB_WIDTH_FIELD_W'(RING_W),
    TB_WIDTH_FIELD_W'(TB_CONTROL_W),
    TB_WIDTH_FIELD_W'(TB_STATUS_W)
  };

  // Unit sizes of this build, which PGO_LAYOUT_SIZES changes
  assign tb_sizes_o = {
    TB_WIDTH_FIELD_W'(ITLB_ENTRIES),
    TB_WIDTH_FIELD_W'(DTLB_ENTRIES),
    TB_WIDTH_FIELD_W'(ITLB_SLOTS),
    TB_WIDTH_FIELD_W'(DTLB_SLOTS),
    TB_WIDTH_FIELD_W'(MISS_QUEUE_DEPTH),
    TB_WIDTH_FIELD_W'(WALKERS),
    TB_WIDTH_FIELD_W'(PWC_S1_ENTRIES),
    TB_WIDTH_FIELD_W'(PWC_G_ENTRIES),
    TB_WIDTH_FIELD_W'(OWN_CACHE_ENTRIES),
    TB_WIDTH_FIELD_W'($bits(l2_slot_t)),
    TB_WIDTH_FIELD_W'($bits(l2_slots_t))
  };

  // Ring, node i feeding node i+1, and the instance resets
  ring_msg_t [NODES-1:0] ring;
  logic [NODES-1:0]      rst_n;

  assign tb_ring_o = ring;

  // Monitor ports gathered by instance
  logic [NODES-1:0]                 apb_psel;
  logic [NODES-1:0]                 apb_penable;
  logic [NODES-1:0]                 apb_pwrite;
  logic [NODES-1:0][APB_ADDR_W-1:0] apb_paddr;
  logic [NODES-1:0][APB_DATA_W-1:0] apb_pwdata;
  logic [NODES-1:0][3:0]            apb_pstrb;
  logic [NODES-1:0][2:0]            apb_pprot;
  logic [NODES-1:0][APB_DATA_W-1:0] apb_prdata;
  logic [NODES-1:0]                 apb_pready;
  logic [NODES-1:0]                 apb_pslverr;

  assign apb_psel = {apb3_psel, apb2_psel, apb1_psel, apb0_psel};
  assign apb_penable = {apb3_penable, apb2_penable, apb1_penable, apb0_penable};
  assign apb_pwrite = {apb3_pwrite, apb2_pwrite, apb1_pwrite, apb0_pwrite};
  assign apb_paddr = {apb3_paddr, apb2_paddr, apb1_paddr, apb0_paddr};
  assign apb_pwdata = {apb3_pwdata, apb2_pwdata, apb1_pwdata, apb0_pwdata};
  assign apb_pstrb = {apb3_pstrb, apb2_pstrb, apb1_pstrb, apb0_pstrb};
  assign apb_pprot = {apb3_pprot, apb2_pprot, apb1_pprot, apb0_pprot};
  assign {apb3_prdata, apb2_prdata, apb1_prdata, apb0_prdata} = apb_prdata;
  assign {apb3_pready, apb2_pready, apb1_pready, apb0_pready} = apb_pready;
  assign {apb3_pslverr, apb2_pslverr, apb1_pslverr, apb0_pslverr} = apb_pslverr;

  // Memory ports gathered by instance
  logic [NODES-1:0]                 axi_awvalid;
  logic [NODES-1:0]                 axi_awready;
  logic [NODES-1:0][AXI_ID_W-1:0]   axi_awid;
  logic [NODES-1:0][AXI_ADDR_W-1:0] axi_awaddr;
  logic [NODES-1:0][7:0]            axi_awlen;
  logic [NODES-1:0][2:0]            axi_awsize;
  logic [NODES-1:0][1:0]            axi_awburst;
  logic [NODES-1:0]                 axi_awlock;
  logic [NODES-1:0][3:0]            axi_awcache;
  logic [NODES-1:0][2:0]            axi_awprot;
  logic [NODES-1:0][3:0]            axi_awqos;
  logic [NODES-1:0][AXI_USER_W-1:0] axi_awuser;
  logic [NODES-1:0]                 axi_wvalid;
  logic [NODES-1:0]                 axi_wready;
  logic [NODES-1:0][AXI_DATA_W-1:0] axi_wdata;
  logic [NODES-1:0][7:0]            axi_wstrb;
  logic [NODES-1:0]                 axi_wlast;
  logic [NODES-1:0]                 axi_bvalid;
  logic [NODES-1:0]                 axi_bready;
  logic [NODES-1:0][AXI_ID_W-1:0]   axi_bid;
  logic [NODES-1:0][1:0]            axi_bresp;
  logic [NODES-1:0]                 axi_arvalid;
  logic [NODES-1:0]                 axi_arready;
  logic [NODES-1:0][AXI_ID_W-1:0]   axi_arid;
  logic [NODES-1:0][AXI_ADDR_W-1:0] axi_araddr;
  logic [NODES-1:0][7:0]            axi_arlen;
  logic [NODES-1:0][2:0]            axi_arsize;
  logic [NODES-1:0][1:0]            axi_arburst;
  logic [NODES-1:0]                 axi_arlock;
  logic [NODES-1:0][3:0]            axi_arcache;
  logic [NODES-1:0][2:0]            axi_arprot;
  logic [NODES-1:0][3:0]            axi_arqos;
  logic [NODES-1:0][AXI_USER_W-1:0] axi_aruser;
  logic [NODES-1:0]                 axi_rvalid;
  logic [NODES-1:0]                 axi_rready;
  logic [NODES-1:0][AXI_ID_W-1:0]   axi_rid;
  logic [NODES-1:0][AXI_DATA_W-1:0] axi_rdata;
  logic [NODES-1:0][1:0]            axi_rresp;
  logic [NODES-1:0]                 axi_rlast;

  assign {axi3_aresetn, axi2_aresetn, axi1_aresetn, axi0_aresetn} = rst_n;
  assign {axi3_awvalid, axi2_awvalid, axi1_awvalid, axi0_awvalid} = axi_awvalid;
  assign axi_awready = {axi3_awready, axi2_awready, axi1_awready, axi0_awready};
  assign {axi3_awid, axi2_awid, axi1_awid, axi0_awid} = axi_awid;
  assign {axi3_awaddr, axi2_awaddr, axi1_awaddr, axi0_awaddr} = axi_awaddr;
  assign {axi3_awlen, axi2_awlen, axi1_awlen, axi0_awlen} = axi_awlen;
  assign {axi3_awsize, axi2_awsize, axi1_awsize, axi0_awsize} = axi_awsize;
  assign {axi3_awburst, axi2_awburst, axi1_awburst, axi0_awburst} = axi_awburst;
  assign {axi3_awlock, axi2_awlock, axi1_awlock, axi0_awlock} = axi_awlock;
  assign {axi3_awcache, axi2_awcache, axi1_awcache, axi0_awcache} = axi_awcache;
  assign {axi3_awprot, axi2_awprot, axi1_awprot, axi0_awprot} = axi_awprot;
  assign {axi3_awqos, axi2_awqos, axi1_awqos, axi0_awqos} = axi_awqos;
  assign {axi3_awuser, axi2_awuser, axi1_awuser, axi0_awuser} = axi_awuser;
  assign {axi3_wvalid, axi2_wvalid, axi1_wvalid, axi0_wvalid} = axi_wvalid;
  assign axi_wready = {axi3_wready, axi2_wready, axi1_wready, axi0_wready};
  assign {axi3_wdata, axi2_wdata, axi1_wdata, axi0_wdata} = axi_wdata;
  assign {axi3_wstrb, axi2_wstrb, axi1_wstrb, axi0_wstrb} = axi_wstrb;
  assign {axi3_wlast, axi2_wlast, axi1_wlast, axi0_wlast} = axi_wlast;
  assign axi_bvalid = {axi3_bvalid, axi2_bvalid, axi1_bvalid, axi0_bvalid};
  assign {axi3_bready, axi2_bready, axi1_bready, axi0_bready} = axi_bready;
  assign axi_bid = {axi3_bid, axi2_bid, axi1_bid, axi0_bid};
  assign axi_bresp = {axi3_bresp, axi2_bresp, axi1_bresp, axi0_bresp};
  assign {axi3_arvalid, axi2_arvalid, axi1_arvalid, axi0_arvalid} = axi_arvalid;
  assign axi_arready = {axi3_arready, axi2_arready, axi1_arready, axi0_arready};
  assign {axi3_arid, axi2_arid, axi1_arid, axi0_arid} = axi_arid;
  assign {axi3_araddr, axi2_araddr, axi1_araddr, axi0_araddr} = axi_araddr;
  assign {axi3_arlen, axi2_arlen, axi1_arlen, axi0_arlen} = axi_arlen;
  assign {axi3_arsize, axi2_arsize, axi1_arsize, axi0_arsize} = axi_arsize;
  assign {axi3_arburst, axi2_arburst, axi1_arburst, axi0_arburst} = axi_arburst;
  assign {axi3_arlock, axi2_arlock, axi1_arlock, axi0_arlock} = axi_arlock;
  assign {axi3_arcache, axi2_arcache, axi1_arcache, axi0_arcache} = axi_arcache;
  assign {axi3_arprot, axi2_arprot, axi1_arprot, axi0_arprot} = axi_arprot;
  assign {axi3_arqos, axi2_arqos, axi1_arqos, axi0_arqos} = axi_arqos;
  assign {axi3_aruser, axi2_aruser, axi1_aruser, axi0_aruser} = axi_aruser;
  assign axi_rvalid = {axi3_rvalid, axi2_rvalid, axi1_rvalid, axi0_rvalid};
  assign {axi3_rready, axi2_rready, axi1_rready, axi0_rready} = axi_rready;
  assign axi_rid = {axi3_rid, axi2_rid, axi1_rid, axi0_rid};
  assign axi_rdata = {axi3_rdata, axi2_rdata, axi1_rdata, axi0_rdata};
  assign axi_rresp = {axi3_rresp, axi2_rresp, axi1_rresp, axi0_rresp};
  assign axi_rlast = {axi3_rlast, axi2_rlast, axi1_rlast, axi0_rlast};

  for (genvar node = 0; node < NODES; node++) begin : g_node
    localparam int unsigned UPSTREAM = (node + NODES - 1) % NODES;

    logic [TB_CONTROL_W-1:0] control;
    xlate_req_t              fetch_req;
    xlate_req_t              load_req;
    xlate_req_t              store_req;
    epoch_tag_t [2:0]        retire_tag;
    fence_req_t              fence_req;
    csr_write_t              csr_write;
    logic                    fetch_ready;
    logic                    load_ready;
    logic                    store_ready;
    logic                    fetch_resp_valid;
    logic                    load_resp_valid;
    logic                    store_resp_valid;
    xlate_resp_t             fetch_resp;
    xlate_resp_t             load_resp;
    xlate_resp_t             store_resp;
    logic                    fence_ready;
    logic                    fence_done;
    logic [ENCLAVE_W-1:0]    enclave;
    logic                    irq;

    assign control = tb_control_i[node*TB_CONTROL_W+:TB_CONTROL_W];
    assign fetch_req = tb_fetch_req_i[node*REQ_W+:REQ_W];
    assign load_req = tb_load_req_i[node*REQ_W+:REQ_W];
    assign store_req = tb_store_req_i[node*REQ_W+:REQ_W];
    assign retire_tag = tb_retire_tag_i[node*RETIRE_W+:RETIRE_W];
    assign fence_req = tb_fence_req_i[node*FENCE_W+:FENCE_W];
    assign csr_write = tb_csr_write_i[node*CSR_W+:CSR_W];
    assign rst_n[node] = control[CONTROL_RESET_N];

    assign tb_status_o[node*TB_STATUS_W+:TB_STATUS_W] = {
      axi_rready[node],
      axi_arvalid[node],
      irq,
      fence_done,
      fence_ready,
      store_resp_valid,
      load_resp_valid,
      fetch_resp_valid,
      store_ready,
      load_ready,
      fetch_ready
    };
    assign tb_fetch_resp_o[node*RESP_W+:RESP_W] = fetch_resp;
    assign tb_load_resp_o[node*RESP_W+:RESP_W] = load_resp;
    assign tb_store_resp_o[node*RESP_W+:RESP_W] = store_resp;
    assign tb_enclave_o[node*ENCLAVE_W+:ENCLAVE_W] = enclave;

    pgo_top #(
      .RING_NODES(NODES)
    ) u_mmu (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n[node]),
      .node_id_i              (NODE_W'(node)),
      .core_fetch_valid_i     (control[CONTROL_FETCH_VALID]),
      .core_fetch_ready_o     (fetch_ready),
      .core_fetch_req_i       (fetch_req),
      .core_fetch_resp_valid_o(fetch_resp_valid),
      .core_fetch_resp_o      (fetch_resp),
      .core_load_valid_i      (control[CONTROL_LOAD_VALID]),
      .core_load_ready_o      (load_ready),
      .core_load_req_i        (load_req),
      .core_load_resp_valid_o (load_resp_valid),
      .core_load_resp_o       (load_resp),
      .core_store_valid_i     (control[CONTROL_STORE_VALID]),
      .core_store_ready_o     (store_ready),
      .core_store_req_i       (store_req),
      .core_store_resp_valid_o(store_resp_valid),
      .core_store_resp_o      (store_resp),
      .core_retire_valid_i    (control[CONTROL_RETIRE_VALID+:3]),
      .core_retire_tag_i      (retire_tag),
      .core_fence_valid_i     (control[CONTROL_FENCE_VALID]),
      .core_fence_ready_o     (fence_ready),
      .core_fence_req_i       (fence_req),
      .core_fence_done_o      (fence_done),
      .core_csr_valid_i       (control[CONTROL_CSR_VALID]),
      .core_csr_write_i       (csr_write),
      .core_enclave_o         (enclave),
      .apb_psel_i             (apb_psel[node]),
      .apb_penable_i          (apb_penable[node]),
      .apb_pwrite_i           (apb_pwrite[node]),
      .apb_paddr_i            (apb_paddr[node]),
      .apb_pwdata_i           (apb_pwdata[node]),
      .apb_pstrb_i            (apb_pstrb[node]),
      .apb_pprot_i            (apb_pprot[node]),
      .apb_prdata_o           (apb_prdata[node]),
      .apb_pready_o           (apb_pready[node]),
      .apb_pslverr_o          (apb_pslverr[node]),
      .axi_awvalid_o          (axi_awvalid[node]),
      .axi_awready_i          (axi_awready[node]),
      .axi_awid_o             (axi_awid[node]),
      .axi_awaddr_o           (axi_awaddr[node]),
      .axi_awlen_o            (axi_awlen[node]),
      .axi_awsize_o           (axi_awsize[node]),
      .axi_awburst_o          (axi_awburst[node]),
      .axi_awlock_o           (axi_awlock[node]),
      .axi_awcache_o          (axi_awcache[node]),
      .axi_awprot_o           (axi_awprot[node]),
      .axi_awqos_o            (axi_awqos[node]),
      .axi_awuser_o           (axi_awuser[node]),
      .axi_wvalid_o           (axi_wvalid[node]),
      .axi_wready_i           (axi_wready[node]),
      .axi_wdata_o            (axi_wdata[node]),
      .axi_wstrb_o            (axi_wstrb[node]),
      .axi_wlast_o            (axi_wlast[node]),
      .axi_bvalid_i           (axi_bvalid[node]),
      .axi_bready_o           (axi_bready[node]),
      .axi_bid_i              (axi_bid[node]),
      .axi_bresp_i            (axi_bresp[node]),
      .axi_arvalid_o          (axi_arvalid[node]),
      .axi_arready_i          (axi_arready[node]),
      .axi_arid_o             (axi_arid[node]),
      .axi_araddr_o           (axi_araddr[node]),
      .axi_arlen_o            (axi_arlen[node]),
      .axi_arsize_o           (axi_arsize[node]),
      .axi_arburst_o          (axi_arburst[node]),
      .axi_arlock_o           (axi_arlock[node]),
      .axi_arcache_o          (axi_arcache[node]),
      .axi_arprot_o           (axi_arprot[node]),
      .axi_arqos_o            (axi_arqos[node]),
      .axi_aruser_o           (axi_aruser[node]),
      .axi_rvalid_i           (axi_rvalid[node]),
      .axi_rready_o           (axi_rready[node]),
      .axi_rid_i              (axi_rid[node]),
      .axi_rdata_i            (axi_rdata[node]),
      .axi_rresp_i            (axi_rresp[node]),
      .axi_rlast_i            (axi_rlast[node]),
      .ring_i                 (ring[UPSTREAM]),
      .ring_o                 (ring[node]),
      .ring_quiesce_i         (control[CONTROL_QUIESCE]),
      .irq_o                  (irq)
    );
  end

endmodule
