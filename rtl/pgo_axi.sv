// AXI4 manager for table reads and log writes
//
// Reads from the walkers and the ownership checker are granted round-robin into one
// address register and take the lowest free ID of an eight-entry pool, which holds the
// requester and tag until the single-beat response returns and is routed back by RID.
// Log records leave as one four-beat burst at a time, with done or error on the B response.

module pgo_axi
  import pgo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walker reads
    input  logic       ptw_axi_read_valid_i,
    output logic       axi_ptw_read_ready_o,
    input  read_req_t  ptw_axi_read_i,
    output logic       axi_ptw_resp_valid_o,
    output read_resp_t axi_ptw_resp_o,

    // Ownership table reads
    input  logic       own_axi_read_valid_i,
    output logic       axi_own_read_ready_o,
    input  read_req_t  own_axi_read_i,
    output logic       axi_own_resp_valid_o,
    output read_resp_t axi_own_resp_o,

    // Log writes
    input  logic       fault_axi_write_valid_i,
    output logic       axi_fault_write_ready_o,
    input  log_write_t fault_axi_write_i,
    output logic       axi_fault_write_done_o,
    output logic       axi_fault_write_error_o,

    // Write address
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [  AXI_ID_W-1:0] axi_awid_o,
    output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [           7:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic                  axi_awlock_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic [           3:0] axi_awqos_o,
    output logic [AXI_USER_W-1:0] axi_awuser_o,

    // Write data and response
    output logic                  axi_wvalid_o,
    input  logic                  axi_wready_i,
    output logic [AXI_DATA_W-1:0] axi_wdata_o,
    output logic [           7:0] axi_wstrb_o,
    output logic                  axi_wlast_o,
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,
    input  logic [  AXI_ID_W-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,

    // Read address
    output logic                  axi_arvalid_o,
    input  logic                  axi_arready_i,
    output logic [  AXI_ID_W-1:0] axi_arid_o,
    output logic [AXI_ADDR_W-1:0] axi_araddr_o,
    output logic [           7:0] axi_arlen_o,
    output logic [           2:0] axi_arsize_o,
    output logic [           1:0] axi_arburst_o,
    output logic                  axi_arlock_o,
    output logic [           3:0] axi_arcache_o,
    output logic [           2:0] axi_arprot_o,
    output logic [           3:0] axi_arqos_o,
    output logic [AXI_USER_W-1:0] axi_aruser_o,

    // Read data
    input  logic                  axi_rvalid_i,
    output logic                  axi_rready_o,
    input  logic [  AXI_ID_W-1:0] axi_rid_i,
    input  logic [AXI_DATA_W-1:0] axi_rdata_i,
    input  logic [           1:0] axi_rresp_i,
    input  logic                  axi_rlast_i
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned BEAT_W = $clog2(LOG_BEATS);
  localparam int unsigned BYTE_OFFSET_W = $clog2(AXI_DATA_W / 8);

  // Normal non-cacheable memory, privileged secure data access, no priority
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b001;
  localparam logic [3:0] AXI_QOS = 4'd0;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8 = 3'(BYTE_OFFSET_W);
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;

  typedef enum logic {
    REQUESTER_PTW = 1'b0,
    REQUESTER_OWN = 1'b1
  } requester_e;

  typedef struct packed {
    requester_e            requester;
    logic [READ_TAG_W-1:0] tag;
  } id_entry_t;

  // Reset release
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ID pool
  logic      [     IDS-1:0] id_busy_q;
  id_entry_t [     IDS-1:0] id_entry_q;
  logic                     id_free_any;
  logic      [AXI_ID_W-1:0] id_free;

  always_comb begin
    id_free_any = 1'b0;
    id_free     = '0;
    for (int unsigned i = IDS; i > 0; i--) begin
      if (!id_busy_q[i-1]) begin
        id_free_any = 1'b1;
        id_free     = AXI_ID_W'(i - 1);
      end
    end
  end

  // Read arbitration
  logic                        ar_valid_q;
  logic                        ar_load;
  logic                        grant_own;
  logic                        last_own_q;
  logic                        ar_slot_ready;
  logic [PA_W-1:BYTE_OFFSET_W] ar_addr_q;
  logic [           KEY_W-1:0] ar_key_q;
  logic [        AXI_ID_W-1:0] ar_id_q;

  assign ar_slot_ready        = active_q && id_free_any && (!ar_valid_q || axi_arready_i);
  assign grant_own            = own_axi_read_valid_i && (!ptw_axi_read_valid_i || !last_own_q);
  assign ar_load              = ar_slot_ready && (ptw_axi_read_valid_i || own_axi_read_valid_i);

  assign axi_ptw_read_ready_o = ar_slot_ready && !grant_own;
  assign axi_own_read_ready_o = ar_slot_ready && grant_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      last_own_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        last_own_q <= grant_own;
      end else if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_addr_q <= grant_own ? own_axi_read_i.addr[PA_W-1:BYTE_OFFSET_W]
                             : ptw_axi_read_i.addr[PA_W-1:BYTE_OFFSET_W];
      ar_key_q <= grant_own ? own_axi_read_i.key : ptw_axi_read_i.key;
      ar_id_q <= id_free;
    end
  end

  assign axi_arvalid_o = ar_valid_q;
  assign axi_arid_o    = ar_id_q;
  assign axi_araddr_o  = {ar_addr_q, BYTE_OFFSET_W'(0)};
  assign axi_arlen_o   = 8'd0;
  assign axi_arsize_o  = AXI_SIZE_8;
  assign axi_arburst_o = AXI_BURST_INCR;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = AXI_CACHE;
  assign axi_arprot_o  = AXI_PROT;
  assign axi_arqos_o   = AXI_QOS;
  assign axi_aruser_o  = ar_key_q;

  // Read responses
  logic r_take;
  logic r_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign axi_rready_o = r_ready_q;
  assign r_take       = axi_rvalid_i && r_ready_q;

  // The ID is freed in the response cycle, so it can be issued again from the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < IDS; i++) begin
        if (ar_load && (id_free == AXI_ID_W'(i))) begin
          id_busy_q[i] <= 1'b1;
        end else if (r_take && (axi_rid_i == AXI_ID_W'(i))) begin
          id_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      id_entry_q[id_free].requester <= grant_own ? REQUESTER_OWN : REQUESTER_PTW;
      id_entry_q[id_free].tag       <= grant_own ? own_axi_read_i.tag : ptw_axi_read_i.tag;
    end
  end

  // Routed response, registered
  id_entry_t  r_entry;
  logic       ptw_resp_valid_q;
  logic       own_resp_valid_q;
  read_resp_t resp_q;

  assign r_entry = id_entry_q[axi_rid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptw_resp_valid_q <= 1'b0;
      own_resp_valid_q <= 1'b0;
    end else begin
      ptw_resp_valid_q <= r_take && (r_entry.requester == REQUESTER_PTW);
      own_resp_valid_q <= r_take && (r_entry.requester == REQUESTER_OWN);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      resp_q.tag   <= r_entry.tag;
      resp_q.data  <= axi_rdata_i;
      resp_q.error <= axi_rresp_i[1];
    end
  end

  assign axi_ptw_resp_valid_o = ptw_resp_valid_q;
  assign axi_ptw_resp_o       = resp_q;
  assign axi_own_resp_valid_o = own_resp_valid_q;
  assign axi_own_resp_o       = resp_q;

  // Log write burst
  logic                            aw_valid_q;
  logic                            w_valid_q;
  logic                            b_wait_q;
  logic [              BEAT_W-1:0] w_beat_q;
  logic [                PA_W-1:0] write_addr_q;
  logic [LOG_BEATS*AXI_DATA_W-1:0] write_data_q;
  logic                            write_idle;
  logic                            write_load;
  logic                            w_last;
  logic                            b_take;
  logic                            write_done_q;
  logic                            write_error_q;

  assign write_idle              = active_q && !aw_valid_q && !w_valid_q && !b_wait_q;
  assign write_load              = write_idle && fault_axi_write_valid_i;
  assign w_last                  = (w_beat_q == BEAT_W'(LOG_BEATS - 1));
  assign b_take                  = b_wait_q && axi_bvalid_i;

  assign axi_fault_write_ready_o = write_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      b_wait_q   <= 1'b0;
      w_beat_q   <= '0;
    end else begin
      if (write_load) begin
        aw_valid_q <= 1'b1;
      end else if (axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end

      if (write_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= '0;
      end else if (w_valid_q && axi_wready_i) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_last) begin
          w_valid_q <= 1'b0;
        end
      end

      if (write_load) begin
        b_wait_q <= 1'b1;
      end else if (b_take) begin
        b_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      write_addr_q <= fault_axi_write_i.addr;
      write_data_q <= fault_axi_write_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q  <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      write_done_q  <= b_take;
      write_error_q <= b_take && axi_bresp_i[1];
    end
  end

  assign axi_fault_write_done_o  = write_done_q;
  assign axi_fault_write_error_o = write_error_q;

  assign axi_awvalid_o = aw_valid_q;
  assign axi_awid_o    = WRITE_ID;
  assign axi_awaddr_o  = write_addr_q;
  assign axi_awlen_o   = 8'(LOG_BEATS - 1);
  assign axi_awsize_o  = AXI_SIZE_8;
  assign axi_awburst_o = AXI_BURST_INCR;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = AXI_CACHE;
  assign axi_awprot_o  = AXI_PROT;
  assign axi_awqos_o   = AXI_QOS;
  assign axi_awuser_o  = '0;

  assign axi_wvalid_o = w_valid_q;
  assign axi_wdata_o  = write_data_q[w_beat_q*AXI_DATA_W+:AXI_DATA_W];
  assign axi_wstrb_o  = '1;
  assign axi_wlast_o  = w_last;
  assign axi_bready_o = b_wait_q;

  // Single-beat reads and the write ID are checked by the bound checker
  logic unused_inputs;
  assign unused_inputs = ^{axi_rlast_i, axi_bid_i, axi_rresp_i[0], axi_bresp_i[0]};

endmodule
