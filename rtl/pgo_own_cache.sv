// Ownership cache: fully associative table words in flops
//
// Each entry holds one 64-bit word of the ownership table tagged by its word address, with a
// bit for each way the word can be used (as a region descriptor or as one of its four page
// entries) that says whether that view names an enclave. A lookup hits only on an entry whose
// view bit is set, and also reports the entry that holds the word whatever its bits. A fill
// takes the entry it is told to refill, else an invalid entry, else the one under a
// round-robin pointer, and a flush clears every valid bit.

module pgo_own_cache
  import pgo_pkg::*;
#(
    parameter int unsigned ENTRIES = OWN_CACHE_ENTRIES,
    parameter int unsigned PORTS = 2,
    parameter int unsigned VIEWS = 5,
    localparam int unsigned WORD_ADDR_W = PA_W - 3,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups
    input  logic [PORTS-1:0][WORD_ADDR_W-1:0] lookup_addr_i,
    input  logic [PORTS-1:0][      VIEWS-1:0] lookup_view_i,
    output logic [PORTS-1:0]                  lookup_hit_o,
    output logic [PORTS-1:0][ AXI_DATA_W-1:0] lookup_data_o,
    output logic [PORTS-1:0]                  lookup_present_o,
    output logic [PORTS-1:0][    INDEX_W-1:0] lookup_index_o,

    // Fill and flush
    input logic                   fill_valid_i,
    input logic [WORD_ADDR_W-1:0] fill_addr_i,
    input logic [ AXI_DATA_W-1:0] fill_data_i,
    input logic [      VIEWS-1:0] fill_names_i,
    input logic                   fill_refill_i,
    input logic [    INDEX_W-1:0] fill_index_i,
    input logic                   flush_i
);

  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0][WORD_ADDR_W-1:0] addr_q;
  logic [ENTRIES-1:0][ AXI_DATA_W-1:0] data_q;
  logic [ENTRIES-1:0][      VIEWS-1:0] names_q;

  // Lookup, one-hot since a word is never cached twice. The view term of each entry is formed
  // beside its address compare, so the hit is no deeper than the match.
  logic [  PORTS-1:0][    ENTRIES-1:0] match;
  logic [  PORTS-1:0][    ENTRIES-1:0] usable;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      lookup_data_o[p]  = '0;
      lookup_index_o[p] = '0;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        match[p][i]  = valid_q[i] && (addr_q[i] == lookup_addr_i[p]);
        usable[p][i] = (names_q[i] & lookup_view_i[p]) != '0;
        if (match[p][i]) begin
          lookup_data_o[p]  = lookup_data_o[p] | data_q[i];
          lookup_index_o[p] = lookup_index_o[p] | INDEX_W'(i);
        end
      end
      lookup_present_o[p] = match[p] != '0;
      lookup_hit_o[p]     = (match[p] & usable[p]) != '0;
    end
  end

  // Victim choice
  logic               invalid_any;
  logic [INDEX_W-1:0] invalid_index;
  logic [INDEX_W-1:0] round_robin_q;
  logic [INDEX_W-1:0] victim;
  logic [INDEX_W-1:0] fill_index;

  always_comb begin
    invalid_any   = 1'b0;
    invalid_index = '0;
    for (int unsigned i = ENTRIES; i > 0; i--) begin
      if (!valid_q[i-1]) begin
        invalid_any   = 1'b1;
        invalid_index = INDEX_W'(i - 1);
      end
    end
  end

  assign victim     = invalid_any ? invalid_index : round_robin_q;
  assign fill_index = fill_refill_i ? fill_index_i : victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      round_robin_q <= '0;
    end else begin
      if (flush_i) begin
        valid_q <= '0;
      end else if (fill_valid_i) begin
        valid_q[fill_index] <= 1'b1;
        if (!fill_refill_i && !invalid_any) begin
          round_robin_q <= round_robin_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i && !flush_i) begin
      addr_q[fill_index]  <= fill_addr_i;
      data_q[fill_index]  <= fill_data_i;
      names_q[fill_index] <= fill_names_i;
    end
  end

endmodule
