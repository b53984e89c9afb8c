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
  // We keep head + 1 in its own register, so the full test is two compares against
  // the configuration and no incrementer. It wraps at 16 bits like the head itself.
  logic [LOG_INDEX_W-1:0] head_q;
  logic [LOG_INDEX_W-1:0] head_plus_q;
  logic                   head_wrap;
  logic [LOG_INDEX_W-1:0] head_next;
  logic                   ring_full;

  assign head_wrap = (head_plus_q >= regs_fault_config_i.size);
  assign head_next = head_wrap ? '0 : head_plus_q;
  assign ring_full = head_wrap ? (regs_fault_config_i.tail == '0)
                               : (head_plus_q == regs_fault_config_i.tail);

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

  // Record address, as a carry select in three parts: each part's sum is formed from
  // the base alone and the carry of the part below picks it or its increment, so
  // that the base, which arrives late from the registers, meets no long carry chain.
  localparam int unsigned ADDR_LOW_W = RECORD_SHIFT + LOG_INDEX_W;
  localparam int unsigned ADDR_HIGH_W = PA_W - ADDR_LOW_W;
  localparam int unsigned INDEX_HALF_W = LOG_INDEX_W / 2;

  // The increment is written as bit flips below a run of ones, because an adder
  // here is merged with the carry select by synthesis into one long ripple chain
  function automatic logic [PA_W-1:0] plus_one(logic [PA_W-1:0] value);
    logic [PA_W-1:0] result;
    logic [PA_W-1:0] below;
    for (int unsigned bit_index = 0; bit_index < PA_W; bit_index++) begin
      below = (PA_W'(1) << bit_index) - PA_W'(1);
      result[bit_index] = ((value & below) == below) ? !value[bit_index] : value[bit_index];
    end
    return result;
  endfunction

  logic [ INDEX_HALF_W:0] index_low;
  logic [ INDEX_HALF_W:0] index_high;
  logic [ INDEX_HALF_W:0] index_high_plus;
  logic [ INDEX_HALF_W:0] index_high_sum;
  logic [  LOG_INDEX_W:0] address_index;
  logic [ADDR_HIGH_W-1:0] base_high;
  logic [ADDR_HIGH_W-1:0] base_high_plus;
  logic [ADDR_HIGH_W-1:0] address_high;
  logic [       PA_W-1:0] record_address;

  assign index_low = {1'b0, regs_fault_config_i.base[RECORD_SHIFT+:INDEX_HALF_W]}
      + {1'b0, head_q[0+:INDEX_HALF_W]};
  assign index_high = {1'b0, regs_fault_config_i.base[RECORD_SHIFT+INDEX_HALF_W+:INDEX_HALF_W]}
      + {1'b0, head_q[INDEX_HALF_W+:INDEX_HALF_W]};
  assign index_high_plus = (INDEX_HALF_W + 1)'(plus_one(PA_W'(index_high)));
  assign index_high_sum = index_low[INDEX_HALF_W] ? index_high_plus : index_high;
  assign address_index = {index_high_sum, index_low[INDEX_HALF_W-1:0]};
  assign base_high = regs_fault_config_i.base[ADDR_LOW_W+:ADDR_HIGH_W];
  assign base_high_plus = ADDR_HIGH_W'(plus_one(PA_W'(base_high)));

  assign address_high = address_index[LOG_INDEX_W] ? base_high_plus : base_high;
  assign record_address = {
    address_high, address_index[LOG_INDEX_W-1:0], regs_fault_config_i.base[RECORD_SHIFT-1:0]
  };

  always_ff @(posedge clk_i) begin
    if (issue) begin
      write_q.addr <= record_address;
      write_q.data <= {
        AXI_DATA_W'(record.paddr), AXI_DATA_W'(record.gpa), record.vaddr, record_word0
      };
    end
  end

  assign fault_axi_write_valid_o = write_valid_q;
  assign fault_axi_write_o       = write_q;

  // Head, overflow count and the write error event
  localparam int unsigned DROPS_MAX = CHANNELS + 1;
  localparam int unsigned DROPS_W = $clog2(DROPS_MAX + 1);

  logic [LOG_INDEX_W-1:0]                  overflow_q;
  logic [    DROPS_W-1:0]                  drops;
  logic [    DROPS_MAX:0][LOG_INDEX_W-1:0] overflow_plus;
  logic [LOG_INDEX_W-1:0]                  overflow_next;
  logic                                    write_error_q;

  assign drops = DROPS_W'($countones(push_drop)) + DROPS_W'(ring_drop);

  // The count saturates so that software never sees it wrap to a small value. Every
  // possible sum is formed from the register alone and saturated on its carry, and
  // the drop count, which depends on the ring state, only selects among them.
  always_comb begin
    for (int unsigned count = 0; count <= DROPS_MAX; count++) begin
      logic [LOG_INDEX_W:0] sum;
      sum = {1'b0, overflow_q} + (LOG_INDEX_W + 1)'(count);
      overflow_plus[count] = sum[LOG_INDEX_W] ? '1 : sum[LOG_INDEX_W-1:0];
    end
    overflow_next = overflow_plus[0];
    for (int unsigned count = 1; count <= DROPS_MAX; count++) begin
      if (drops == DROPS_W'(count)) begin
        overflow_next = overflow_plus[count];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_plus_q   <= LOG_INDEX_W'(1);
      overflow_q    <= '0;
      write_error_q <= 1'b0;
    end else begin
      if (write_busy_q && axi_fault_write_done_i) begin
        head_q      <= head_next;
        head_plus_q <= head_next + LOG_INDEX_W'(1);
      end
      overflow_q    <= overflow_next;
      write_error_q <= write_busy_q && axi_fault_write_done_i && axi_fault_write_error_i;
    end
  end

  assign fault_regs_status_o.head        = head_q;
  assign fault_regs_status_o.overflow    = overflow_q;
  assign fault_regs_status_o.write_error = write_error_q;

endmodule
