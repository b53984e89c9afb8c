// Invariant harness of the L2 array and a mutated copy of it
//
// Both copies take the same inputs, reset included. The RAM is taken out of both, so they
// share its read data and are compared on the row data and mask that they drive. The
// script exposes every register of both copies as an output port (yosys expose), and the
// harness compares them. The written-entry and hit registers have no reset and are read
// only while written_q or touch_valid_q marks them as loaded (the written set and way also
// mask the valid copies, under the same written_q bit), so they are compared only then, and
// a mutant may load them at other times. Every other register, the ports' valid copies
// included, must match in every cycle.
//
// The mutated copy's logic reads its registers through cuts (yosys expose -cut): the gold
// copy's value of each register that must always match, and of each written-entry or hit
// register while it is loaded, and its own value otherwise. Its own registers still feed
// the comparisons. In every cycle in which the comparisons hold, the cuts pass on exactly
// the copy's own values, so from the common start state both miters run the same, and a
// proof that the comparisons always hold covers the plain miter too.
//
// We cut the copy because its next-state logic then works on the gold copy's state, so
// ABC's sweeping finds the two copies' logic equal net by net and merges their registers.
// Over separate registers that logic is equal only under the invariant. On the array before
// its valid copies, ABC's dprove on the plain miter found no verdict in 1,500 s, nor did a
// one-step induction of this invariant with yices in twelve minutes.

module pgo_l2_array_invariant
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic       [   L2_PORTS-1:0]                 port_enable_i,
    input logic       [   L2_PORTS-1:0]                 port_write_i,
    input logic       [   L2_PORTS-1:0][  L2_SET_W-1:0] port_set_i,
    input logic       [   L2_PORTS-1:0][   L2_WAYS-1:0] port_ways_i,
    input tlb_entry_t [   L2_PORTS-1:0]                 port_entry_i,
    input logic       [ L2_SOURCES-1:0][  L2_SET_W-1:0] source_set_i,
    input logic       [   L2_PORTS-1:0][L2_SOURCES-1:0] port_source_i,
    input logic                                         write_stale_i,
    input logic       [L2_CHANNELS-1:0][  L2_SET_W-1:0] flag_set_i,
    input logic                                         pending_large_i,
    input logic       [   L2_SET_W-1:0]                 pending_set_i,
    input logic       [   L2_SET_W-1:0]                 query_set_i,
    input logic       [   L2_LANES-1:0]                 touch_valid_i,
    input logic       [   L2_LANES-1:0][  L2_SET_W-1:0] touch_set_i,
    input logic       [   L2_LANES-1:0][  L2_WAY_W-1:0] touch_way_i,
    input logic                                         bump_valid_i,
    input bump_t                                        bump_i,
    input logic                                         flush_i,
    input logic       [   L2_PORTS-1:0][   L2_WAYS-1:0] sweep_clear_i,
    input logic       [   L2_PORTS-1:0][  L2_ROW_W-1:0] row_rdata_i
);

  // Ports and registers of one copy
  typedef struct packed {
    logic [L2_PORTS-1:0][L2_SET_W-1:0]              port_set;
    logic [L2_PORTS-1:0][L2_WAYS-1:0]               port_valid;
    tlb_entry_t [L2_PORTS-1:0][L2_WAYS-1:0]         port_entry;
    logic [L2_CHANNELS-1:0]                         flag;
    logic [L2_WAY_W-1:0]                            query_victim;
    logic [L2_PORTS-1:0][L2_ROW_W-1:0]              row_wdata;
    logic [L2_PORTS-1:0][L2_ROW_W-1:0]              row_wmask;
    logic [L2_SETS-1:0][L2_WAYS-1:0]                valid_q;
    logic [L2_SETS-1:0][L2_WAYS-1:0]                large_q;
    logic [L2_SETS-1:0][L2_WAYS-1:0][ENCLAVE_W-1:0] enclave_q;
    logic [L2_SETS-1:0][L2_WAYS-1:0][ENCLAVE_W-1:0] owner_q;
    logic [L2_SETS-1:0][2:0]                        plru_q;
    logic [L2_SETS-1:0]                             flag_q;
    logic [L2_PORTS-1:0][L2_SET_W-1:0]              read_set_q;
    logic [L2_PORTS-1:0][L2_WAYS-1:0]               copy_q;
    logic [L2_PORTS-1:0]                            written_q;
    logic                                           written_stale_q;
    logic [L2_PORTS-1:0][L2_SET_W-1:0]              written_set_q;
    logic [L2_PORTS-1:0][L2_WAY_W-1:0]              written_way_q;
    logic [L2_PORTS-1:0]                            written_large_q;
    logic [L2_PORTS-1:0][ENCLAVE_W-1:0]             written_enclave_q;
    logic [L2_PORTS-1:0][ENCLAVE_W-1:0]             written_owner_q;
    logic [L2_LANES-1:0]                            touch_valid_q;
    logic [L2_LANES-1:0][L2_SET_W-1:0]              touch_set_q;
    logic [L2_LANES-1:0][L2_WAY_W-1:0]              touch_way_q;
  } copy_t;

  copy_t                               gold;
  copy_t                               mutant;

  // Registers that the mutated copy reads
  logic  [L2_PORTS-1:0][ L2_SET_W-1:0] written_set;
  logic  [L2_PORTS-1:0][ L2_WAY_W-1:0] written_way;
  logic  [L2_PORTS-1:0]                written_large;
  logic  [L2_PORTS-1:0][ENCLAVE_W-1:0] written_enclave;
  logic  [L2_PORTS-1:0][ENCLAVE_W-1:0] written_owner;
  logic  [L2_LANES-1:0][ L2_SET_W-1:0] touch_set;
  logic  [L2_LANES-1:0][ L2_WAY_W-1:0] touch_way;

  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      written_set[port]     = mutant.written_set_q[port];
      written_way[port]     = mutant.written_way_q[port];
      written_large[port]   = mutant.written_large_q[port];
      written_enclave[port] = mutant.written_enclave_q[port];
      written_owner[port]   = mutant.written_owner_q[port];
      if (gold.written_q[port]) begin
        written_set[port]     = gold.written_set_q[port];
        written_way[port]     = gold.written_way_q[port];
        written_large[port]   = gold.written_large_q[port];
        written_enclave[port] = gold.written_enclave_q[port];
        written_owner[port]   = gold.written_owner_q[port];
      end
    end
    for (int lane = 0; lane < L2_LANES; lane++) begin
      touch_set[lane] = mutant.touch_set_q[lane];
      touch_way[lane] = mutant.touch_way_q[lane];
      if (gold.touch_valid_q[lane]) begin
        touch_set[lane] = gold.touch_set_q[lane];
        touch_way[lane] = gold.touch_way_q[lane];
      end
    end
  end

  // Copies
  pgo_l2_array_gold u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .port_enable_i    (port_enable_i),
      .port_write_i     (port_write_i),
      .port_set_i       (port_set_i),
      .port_ways_i      (port_ways_i),
      .port_entry_i     (port_entry_i),
      .source_set_i     (source_set_i),
      .port_source_i    (port_source_i),
      .write_stale_i    (write_stale_i),
      .port_set_o       (gold.port_set),
      .port_valid_o     (gold.port_valid),
      .port_entry_o     (gold.port_entry),
      .flag_set_i       (flag_set_i),
      .pending_large_i  (pending_large_i),
      .pending_set_i    (pending_set_i),
      .flag_o           (gold.flag),
      .query_set_i      (query_set_i),
      .query_victim_o   (gold.query_victim),
      .touch_valid_i    (touch_valid_i),
      .touch_set_i      (touch_set_i),
      .touch_way_i      (touch_way_i),
      .bump_valid_i     (bump_valid_i),
      .bump_i           (bump_i),
      .flush_i          (flush_i),
      .sweep_clear_i    (sweep_clear_i),
      .row_rdata        (row_rdata_i),
      .row_wdata        (gold.row_wdata),
      .row_wmask        (gold.row_wmask),
      .valid_q          (gold.valid_q),
      .large_q          (gold.large_q),
      .enclave_q        (gold.enclave_q),
      .owner_q          (gold.owner_q),
      .plru_q           (gold.plru_q),
      .flag_q           (gold.flag_q),
      .read_set_q       (gold.read_set_q),
      .copy_q           (gold.copy_q),
      .written_q        (gold.written_q),
      .written_stale_q  (gold.written_stale_q),
      .written_set_q    (gold.written_set_q),
      .written_way_q    (gold.written_way_q),
      .written_large_q  (gold.written_large_q),
      .written_enclave_q(gold.written_enclave_q),
      .written_owner_q  (gold.written_owner_q),
      .touch_valid_q    (gold.touch_valid_q),
      .touch_set_q      (gold.touch_set_q),
      .touch_way_q      (gold.touch_way_q)
  );

  pgo_l2_array_mutant u_mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .port_enable_i      (port_enable_i),
      .port_write_i       (port_write_i),
      .port_set_i         (port_set_i),
      .port_ways_i        (port_ways_i),
      .port_entry_i       (port_entry_i),
      .source_set_i       (source_set_i),
      .port_source_i      (port_source_i),
      .write_stale_i      (write_stale_i),
      .port_set_o         (mutant.port_set),
      .port_valid_o       (mutant.port_valid),
      .port_entry_o       (mutant.port_entry),
      .flag_set_i         (flag_set_i),
      .pending_large_i    (pending_large_i),
      .pending_set_i      (pending_set_i),
      .flag_o             (mutant.flag),
      .query_set_i        (query_set_i),
      .query_victim_o     (mutant.query_victim),
      .touch_valid_i      (touch_valid_i),
      .touch_set_i        (touch_set_i),
      .touch_way_i        (touch_way_i),
      .bump_valid_i       (bump_valid_i),
      .bump_i             (bump_i),
      .flush_i            (flush_i),
      .sweep_clear_i      (sweep_clear_i),
      .row_rdata          (row_rdata_i),
      .valid_q_i          (gold.valid_q),
      .large_q_i          (gold.large_q),
      .enclave_q_i        (gold.enclave_q),
      .owner_q_i          (gold.owner_q),
      .plru_q_i           (gold.plru_q),
      .flag_q_i           (gold.flag_q),
      .read_set_q_i       (gold.read_set_q),
      .copy_q_i           (gold.copy_q),
      .written_q_i        (gold.written_q),
      .written_stale_q_i  (gold.written_stale_q),
      .touch_valid_q_i    (gold.touch_valid_q),
      .written_set_q_i    (written_set),
      .written_way_q_i    (written_way),
      .written_large_q_i  (written_large),
      .written_enclave_q_i(written_enclave),
      .written_owner_q_i  (written_owner),
      .touch_set_q_i      (touch_set),
      .touch_way_q_i      (touch_way),
      .row_wdata          (mutant.row_wdata),
      .row_wmask          (mutant.row_wmask),
      .valid_q            (mutant.valid_q),
      .large_q            (mutant.large_q),
      .enclave_q          (mutant.enclave_q),
      .owner_q            (mutant.owner_q),
      .plru_q             (mutant.plru_q),
      .flag_q             (mutant.flag_q),
      .read_set_q         (mutant.read_set_q),
      .copy_q             (mutant.copy_q),
      .written_q          (mutant.written_q),
      .written_stale_q    (mutant.written_stale_q),
      .written_set_q      (mutant.written_set_q),
      .written_way_q      (mutant.written_way_q),
      .written_large_q    (mutant.written_large_q),
      .written_enclave_q  (mutant.written_enclave_q),
      .written_owner_q    (mutant.written_owner_q),
      .touch_valid_q      (mutant.touch_valid_q),
      .touch_set_q        (mutant.touch_set_q),
      .touch_way_q        (mutant.touch_way_q)
  );

  // Ports
  always_comb begin
    assert (mutant.port_set == gold.port_set);
    assert (mutant.port_valid == gold.port_valid);
    assert (mutant.port_entry == gold.port_entry);
    assert (mutant.flag == gold.flag);
    assert (mutant.query_victim == gold.query_victim);
    assert (mutant.row_wdata == gold.row_wdata);
    assert (mutant.row_wmask == gold.row_wmask);
  end

  // Registers read in every cycle
  always_comb begin
    assert (mutant.valid_q == gold.valid_q);
    assert (mutant.large_q == gold.large_q);
    assert (mutant.enclave_q == gold.enclave_q);
    assert (mutant.owner_q == gold.owner_q);
    assert (mutant.plru_q == gold.plru_q);
    assert (mutant.flag_q == gold.flag_q);
    assert (mutant.read_set_q == gold.read_set_q);
    assert (mutant.copy_q == gold.copy_q);
    assert (mutant.written_q == gold.written_q);
    assert (mutant.written_stale_q == gold.written_stale_q);
    assert (mutant.touch_valid_q == gold.touch_valid_q);
  end

  // Registers read only while loaded
  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      if (gold.written_q[port]) begin
        assert (mutant.written_set_q[port] == gold.written_set_q[port]);
        assert (mutant.written_way_q[port] == gold.written_way_q[port]);
        assert (mutant.written_large_q[port] == gold.written_large_q[port]);
        assert (mutant.written_enclave_q[port] == gold.written_enclave_q[port]);
        assert (mutant.written_owner_q[port] == gold.written_owner_q[port]);
      end
    end
    for (int lane = 0; lane < L2_LANES; lane++) begin
      if (gold.touch_valid_q[lane]) begin
        assert (mutant.touch_set_q[lane] == gold.touch_set_q[lane]);
        assert (mutant.touch_way_q[lane] == gold.touch_way_q[lane]);
      end
    end
  end

endmodule
