// Ownership-violation log writer
//
// Records from the three TLB ports enter a four-entry queue in port order (fetch, load,
// store) and leave one at a time as a 32-byte burst to LOG_BASE + head * 32. A record that
// finds the queue full, or the ring full when it reaches the head of the queue, is dropped
// and counted in the overflow count. Head advances when the burst's response returns, also
// on a write error, which is kept as a sticky status bit.

module pgo_fault
  import pgo_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_id_i,

    // Records: fetch, load, store
    input logic        [2:0] tlb_fault_log_valid_i,
    input log_record_t [2:0] tlb_fault_log_i,

    input  log_config_t regs_fault_config_i,
    output log_status_t fault_regs_status_o,

    // Burst to memory
    output logic       fault_axi_write_valid_o,
    input  logic       axi_fault_write_ready_i,
    output log_write_t fault_axi_write_o,
    input  logic       axi_fault_write_done_i,
    input  logic       axi_fault_write_error_i
);

  localparam int unsigned CHANNELS = 3;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned QUEUE_COUNT_W = PTR_W + 1;
  localparam int unsigned RECORD_SHIFT = 5;

  // Bit positions in word 0 of a record
  localparam int unsigned REQUESTER_LSB = 0;
  localparam int unsigned OWNER_LSB = 8;
  localparam int unsigned OWNED_BIT = 16;
  localparam int unsigned STATE_LSB = 17;
  localparam int unsigned ACCESS_LSB = 20;
  localparam int unsigned TABLE_PAGE_BIT = 22;
  localparam int unsigned G_STAGE_BIT = 23;
  localparam int unsigned NODE_LSB = 24;

  logic enabled;

  assign enabled = (regs_fault_config_i.size != '0);

  // Record queue
  log_record_t [        DEPTH-1:0]            queue_q;
  logic        [        PTR_W-1:0]            queue_head_q;
  logic        [        PTR_W-1:0]            queue_tail_q;
  logic        [QUEUE_COUNT_W-1:0]            queue_count_q;
  logic        [     CHANNELS-1:0]            push;
  logic        [     CHANNELS-1:0][PTR_W-1:0] push_index;
  logic        [     CHANNELS-1:0]            push_drop;
  logic        [QUEUE_COUNT_W-1:0]            push_count;
  logic                                       pop;

  // Records are taken in port order while space lasts; later ones in the cycle are dropped
  always_comb begin
    push_count = '0;
    push       = '0;
    push_index = '0;
    push_drop  = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (tlb_fault_log_valid_i[c] && enabled) begin
        if ((queue_count_q + push_count) < QUEUE_COUNT_W'(DEPTH)) begin
          push[c]       = 1'b1;
          push_index[c] = queue_tail_q + PTR_W'(push_count);
          push_count    = push_count + 1'b1;
        end else begin
          push_drop[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_tail_q  <= queue_tail_q + PTR_W'(push_count);
      queue_head_q  <= queue_head_q + PTR_W'(pop);
      queue_count_q <= queue_count_q + push_count - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (push[c]) begin
        queue_q[push_index[c]] <= tlb_fault_log_i[c];
      end
    end
  end

  // Ring position
  logic [LOG_INDEX_W-1:0] head_q;
  logic [LOG_INDEX_W-1:0] head_next;
  logic                   ring_full;

  assign head_next = ((head_q + 1'b1) >= regs_fault_config_i.size) ? '0 : head_q + 1'b1;
  assign ring_full = (head_next == regs_fault_config_i.tail);

  // Burst issue, one at a time
  logic                         write_valid_q;
  logic                         write_busy_q;
  log_write_t                   write_q;
  logic                         issue;
  logic                         ring_drop;
  log_record_t                  record;
  logic        [AXI_DATA_W-1:0] record_word0;

  assign record    = queue_q[queue_head_q];
  assign issue     = (queue_count_q != '0) && !write_busy_q && enabled && !ring_full;
  assign ring_drop = (queue_count_q != '0) && !write_busy_q && enabled && ring_full;
  assign pop       = (queue_count_q != '0) && !write_busy_q;

  always_comb begin
    record_word0                           = '0;
    record_word0[REQUESTER_LSB+:ENCLAVE_W] = record.requester;
    record_word0[OWNER_LSB+:ENCLAVE_W]     = record.owner;
    record_word0[OWNED_BIT]                = record.owned;
    record_word0[STATE_LSB+:2]             = record.state;
    record_word0[ACCESS_LSB+:2]            = record.access;
    record_word0[TABLE_PAGE_BIT]           = record.table_page;
    record_word0[G_STAGE_BIT]              = record.g_stage;
    record_word0[NODE_LSB+:NODE_W]         = node_id_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_busy_q  <= 1'b0;
    end else begin
      if (issue) begin
        write_valid_q <= 1'b1;
        write_busy_q  <= 1'b1;
      end else begin
        if (axi_fault_write_ready_i) begin
          write_valid_q <= 1'b0;
        end
        if (axi_fault_write_done_i) begin
          write_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      write_q.addr <= regs_fault_config_i.base + PA_W'({head_q, RECORD_SHIFT'(0)});
      write_q.data <= {
        AXI_DATA_W'(record.paddr), AXI_DATA_W'(record.gpa), record.vaddr, record_word0
      };
    end
  end

  assign fault_axi_write_valid_o = write_valid_q;
  assign fault_axi_write_o       = write_q;

  // Head, overflow count and the write error event
  logic [LOG_INDEX_W-1:0] overflow_q;
  logic [LOG_INDEX_W-1:0] overflow_sum;
  logic                   write_error_q;

  assign overflow_sum = overflow_q + LOG_INDEX_W'($countones(push_drop)) + LOG_INDEX_W'(ring_drop);

  // The count saturates so that software never sees it wrap to a small value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      overflow_q    <= '0;
      write_error_q <= 1'b0;
    end else begin
      if (write_busy_q && axi_fault_write_done_i) begin
        head_q <= head_next;
      end
      if (overflow_sum < overflow_q) begin
        overflow_q <= '1;
      end else begin
        overflow_q <= overflow_sum;
      end
      write_error_q <= write_busy_q && axi_fault_write_done_i && axi_fault_write_error_i;
    end
  end

  assign fault_regs_status_o.head        = head_q;
  assign fault_regs_status_o.overflow    = overflow_q;
  assign fault_regs_status_o.write_error = write_error_q;

endmodule
