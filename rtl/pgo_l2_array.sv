// Set-associative array of 4 KiB and 64 KiB entries: 256 sets of four ways in one dual-port
// RAM row that holds whole entries, enclaves included. Valid bits, copies of the enclaves and
// 64 KiB markers for bump clears and set flags, and the pseudo-LRU state stay in flops. In the
// address cycle each port's four valid bits are read from the registered set of every source,
// picked by the grant's port select and registered, so that the read data meets no flop read.

module pgo_l2_array
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // RAM ports
    input  logic       [   L2_PORTS-1:0]                 port_enable_i,
    input  logic       [   L2_PORTS-1:0]                 port_write_i,
    input  logic       [   L2_PORTS-1:0][  L2_SET_W-1:0] port_set_i,
    input  logic       [   L2_PORTS-1:0][   L2_WAYS-1:0] port_ways_i,
    input  tlb_entry_t [   L2_PORTS-1:0]                 port_entry_i,
    // Registered set of every source of a port, and the one-hot source of each port
    input  logic       [ L2_SOURCES-1:0][  L2_SET_W-1:0] source_set_i,
    input  logic       [   L2_PORTS-1:0][L2_SOURCES-1:0] port_source_i,
    // A write made in a cycle with a bump or invalidation installs nothing
    input  logic                                         write_stale_i,
    // Read results and valid copies, one cycle after the read
    output logic       [   L2_PORTS-1:0][  L2_SET_W-1:0] port_set_o,
    output logic       [   L2_PORTS-1:0][   L2_WAYS-1:0] port_valid_o,
    output tlb_entry_t [   L2_PORTS-1:0][   L2_WAYS-1:0] port_entry_o,
    // 64 KiB markers of the sets that the channels would probe
    input  logic       [L2_CHANNELS-1:0][  L2_SET_W-1:0] flag_set_i,
    // A 64 KiB fill on its way, whose set reads as flagged ahead of its write
    input  logic                                         pending_large_i,
    input  logic       [   L2_SET_W-1:0]                 pending_set_i,
    output logic       [L2_CHANNELS-1:0]                 flag_o,
    // Replacement victim of the fill's set
    input  logic       [   L2_SET_W-1:0]                 query_set_i,
    output logic       [   L2_WAY_W-1:0]                 query_victim_o,
    // Replacement updates, applied in the next cycle
    input  logic       [   L2_LANES-1:0]                 touch_valid_i,
    input  logic       [   L2_LANES-1:0][  L2_SET_W-1:0] touch_set_i,
    input  logic       [   L2_LANES-1:0][  L2_WAY_W-1:0] touch_way_i,
    // Clears
    input  logic                                         bump_valid_i,
    input  bump_t                                        bump_i,
    input  logic                                         flush_i,
    input  logic       [   L2_PORTS-1:0][   L2_WAYS-1:0] sweep_clear_i
);

  logic [ L2_SETS-1:0][ L2_WAYS-1:0]                valid_q;
  logic [ L2_SETS-1:0][ L2_WAYS-1:0]                large_q;
  logic [ L2_SETS-1:0][ L2_WAYS-1:0][ENCLAVE_W-1:0] enclave_q;
  logic [ L2_SETS-1:0][ L2_WAYS-1:0][ENCLAVE_W-1:0] owner_q;
  logic [ L2_SETS-1:0][         2:0]                plru_q;
  logic [L2_PORTS-1:0][L2_SET_W-1:0]                read_set_q;

  // RAM row
  logic [L2_PORTS-1:0][L2_ROW_W-1:0]                row_wdata;
  logic [L2_PORTS-1:0][L2_ROW_W-1:0]                row_wmask;
  logic [L2_PORTS-1:0][L2_ROW_W-1:0]                row_rdata;

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      row_wdata[port] = '0;
      row_wmask[port] = '0;
      for (int way = 0; way < L2_WAYS; way++) begin
        row_wdata[port][way*L2_RECORD_W+:L2_RECORD_W] = pack_record(port_entry_i[port]);
        row_wmask[port][way*L2_RECORD_W+:L2_RECORD_W] = {L2_RECORD_W{port_ways_i[port][way]}};
      end
    end
  end

  pgo_ram_2p #(
      .WIDTH(L2_ROW_W),
      .DEPTH(L2_SETS)
  ) u_ram (
      .clk_i     (clk_i),
      .a_enable_i(port_enable_i[0]),
      .a_write_i (port_write_i[0]),
      .a_addr_i  (port_set_i[0]),
      .a_wdata_i (row_wdata[0]),
      .a_wmask_i (row_wmask[0]),
      .a_rdata_o (row_rdata[0]),
      .b_enable_i(port_enable_i[1]),
      .b_write_i (port_write_i[1]),
      .b_addr_i  (port_set_i[1]),
      .b_wdata_i (row_wdata[1]),
      .b_wmask_i (row_wmask[1]),
      .b_rdata_o (row_rdata[1])
  );

  // Read data straight from the RAM row
  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      port_set_o[port] = read_set_q[port];
      for (int way = 0; way < L2_WAYS; way++) begin
        port_entry_o[port][way] = unpack_record(row_rdata[port][way*L2_RECORD_W+:L2_RECORD_W]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_set_q <= '0;
    end else begin
      for (int port = 0; port < L2_PORTS; port++) begin
        if (port_enable_i[port] && !port_write_i[port]) begin
          read_set_q[port] <= port_set_i[port];
        end
      end
    end
  end

  // Writes reach the flop fields one cycle after the RAM. The write enable comes
  // from the port grant late in its cycle, which leaves no time to decode it into
  // every set. A read of the written set can start in the next cycle at the
  // earliest, and its valid copy takes the written way as invalid. The 64 KiB
  // marker is set while a 64 KiB fill is on its way instead, so that requests
  // taken from the cycle after its pick already ask for the second probe.
  logic [L2_PORTS-1:0]                written_q;
  logic                               written_stale_q;
  logic [L2_PORTS-1:0][ L2_SET_W-1:0] written_set_q;
  logic [L2_PORTS-1:0][ L2_WAY_W-1:0] written_way_q;
  logic [L2_PORTS-1:0]                written_large_q;
  logic [L2_PORTS-1:0][ENCLAVE_W-1:0] written_enclave_q;
  logic [L2_PORTS-1:0][ENCLAVE_W-1:0] written_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= '0;
      written_stale_q <= 1'b0;
    end else begin
      written_q       <= port_enable_i & port_write_i;
      written_stale_q <= write_stale_i;
    end
  end

  function automatic logic [L2_WAY_W-1:0] way_index(logic [L2_WAYS-1:0] ways);
    logic [L2_WAY_W-1:0] index;
    index = '0;
    for (int way = 0; way < L2_WAYS; way++) begin
      if (ways[way]) begin
        index = L2_WAY_W'(way);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < L2_PORTS; port++) begin
      if (port_enable_i[port] && port_write_i[port]) begin
        written_set_q[port]     <= port_set_i[port];
        written_way_q[port]     <= way_index(port_ways_i[port]);
        written_large_q[port]   <= (port_entry_i[port].size == SIZE_64K);
        written_enclave_q[port] <= port_entry_i[port].enclave;
        written_owner_q[port]   <= port_entry_i[port].owner;
      end
    end
  end

  // 64 KiB markers, one bit a set kept from the next valid and size bits, so that
  // the lookup issue reads a single bit
  logic [L2_SETS-1:0] flag_q;

  always_comb begin
    for (int channel = 0; channel < L2_CHANNELS; channel++) begin
      flag_o[channel] = flag_q[flag_set_i[channel]];
    end
  end

  assign query_victim_o = plru_victim(plru_q[query_set_i]);

  // Valid copies. Every source reads the valid bits of its own set, and the clears of this
  // cycle are applied before the port select, so that only the select follows the grant. A
  // way written in the previous cycle reads as invalid, because the flops take that write
  // only now and the copy takes clears, never a write.
  logic [L2_SOURCES-1:0][L2_WAYS-1:0] source_valid;
  logic [  L2_PORTS-1:0][L2_WAYS-1:0] copy_next;
  logic [  L2_PORTS-1:0][L2_WAYS-1:0] copy_q;

  always_comb begin
    for (int source = 0; source < L2_SOURCES; source++) begin
      source_valid[source] = valid_q[source_set_i[source]];
      for (int port = 0; port < L2_PORTS; port++) begin
        if (written_q[port] && (written_set_q[port] == source_set_i[source])) begin
          source_valid[source][written_way_q[port]] = 1'b0;
        end
        if (read_set_q[port] == source_set_i[source]) begin
          source_valid[source] = source_valid[source] & ~sweep_clear_i[port];
        end
      end
      if (flush_i) begin
        source_valid[source] = '0;
      end
    end
    for (int port = 0; port < L2_PORTS; port++) begin
      copy_next[port] = '0;
      for (int source = 0; source < L2_SOURCES; source++) begin
        copy_next[port] = copy_next[port]
            | (source_valid[source] & {L2_WAYS{port_source_i[port][source]}});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      copy_q <= copy_next;
    end
  end

  assign port_valid_o = copy_q;

  // Flop fields of the previous cycle's writes
  logic [L2_SETS-1:0][L2_WAYS-1:0]                large_next;
  logic [L2_SETS-1:0][L2_WAYS-1:0][ENCLAVE_W-1:0] enclave_next;
  logic [L2_SETS-1:0][L2_WAYS-1:0][ENCLAVE_W-1:0] owner_next;

  always_comb begin
    large_next   = large_q;
    enclave_next = enclave_q;
    owner_next   = owner_q;
    for (int port = 0; port < L2_PORTS; port++) begin
      if (written_q[port]) begin
        large_next[written_set_q[port]][written_way_q[port]]   = written_large_q[port];
        enclave_next[written_set_q[port]][written_way_q[port]] = written_enclave_q[port];
        owner_next[written_set_q[port]][written_way_q[port]]   = written_owner_q[port];
      end
    end
  end

  // Valid bits; clears come after the late write, because the entry was written
  // to the RAM before the clear
  logic [L2_SETS-1:0][L2_WAYS-1:0] valid_next;

  always_comb begin
    valid_next = valid_q;
    for (int port = 0; port < L2_PORTS; port++) begin
      if (written_q[port]) begin
        valid_next[written_set_q[port]][written_way_q[port]] = !written_stale_q;
      end
    end
    for (int set = 0; set < L2_SETS; set++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (flush_i) begin
          valid_next[set][way] = 1'b0;
        end
        if (bump_valid_i && ((enclave_next[set][way] == bump_i.enclave)
                             || (owner_next[set][way] == bump_i.enclave))) begin
          valid_next[set][way] = 1'b0;
        end
      end
    end
    for (int port = 0; port < L2_PORTS; port++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        if (sweep_clear_i[port][way]) begin
          valid_next[read_set_q[port]][way] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      large_q   <= '0;
      enclave_q <= '0;
      owner_q   <= '0;
      flag_q    <= '0;
    end else begin
      valid_q   <= valid_next;
      large_q   <= large_next;
      enclave_q <= enclave_next;
      owner_q   <= owner_next;
      for (int set = 0; set < L2_SETS; set++) begin
        flag_q[set] <= (|(valid_next[set] & large_next[set]))
            || (pending_large_i && (pending_set_i == L2_SET_W'(set)));
      end
    end
  end

  // Hits are applied to the pseudo-LRU one cycle late, like the writes. The hit way
  // comes from the RAM read data, which leaves no time in its own cycle for the
  // 256-set update, and the replacement state is only a hint.
  logic [L2_LANES-1:0]               touch_valid_q;
  logic [L2_LANES-1:0][L2_SET_W-1:0] touch_set_q;
  logic [L2_LANES-1:0][L2_WAY_W-1:0] touch_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= '0;
    end else begin
      touch_valid_q <= touch_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (touch_valid_i[lane]) begin
        touch_set_q[lane] <= touch_set_i[lane];
        touch_way_q[lane] <= touch_way_i[lane];
      end
    end
  end

  // Pseudo-LRU, the previous cycle's hits in lane order, then its written ways
  logic [L2_SETS-1:0][2:0] plru_next;

  always_comb begin
    plru_next = plru_q;
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (touch_valid_q[lane]) begin
        plru_next[touch_set_q[lane]] = plru_touch(plru_next[touch_set_q[lane]], touch_way_q[lane]);
      end
    end
    for (int port = 0; port < L2_PORTS; port++) begin
      if (written_q[port]) begin
        plru_next[written_set_q[port]] =
            plru_touch(plru_next[written_set_q[port]], written_way_q[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      plru_q <= plru_next;
    end
  end

endmodule
