// Assertions on the ownership cache: no word is held in two lines

module pgo_own_cache_checker
  import pgo_pkg::*;
#(
    parameter int unsigned ENTRIES = OWN_CACHE_ENTRIES,
    parameter int unsigned PORTS = 2,
    localparam int unsigned WORD_ADDR_W = PA_W - 3,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [      PORTS-1:0][WORD_ADDR_W-1:0] lookup_addr_i,
    input logic                                    fill_valid_i,
    input logic [WORD_ADDR_W-1:0]                  fill_addr_i,
    input logic                                    flush_i,
    input logic [    ENTRIES-1:0]                  valid_q,
    input logic [    ENTRIES-1:0][WORD_ADDR_W-1:0] addr_q,
    input logic [    INDEX_W-1:0]                  fill_index
);

  logic                          fill_elsewhere;
  logic [PORTS-1:0][ENTRIES-1:0] lookup_match;

  always_comb begin
    fill_elsewhere = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (valid_q[i] && (addr_q[i] == fill_addr_i) && (fill_index != INDEX_W'(i))) begin
        fill_elsewhere = 1'b1;
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        lookup_match[p][i] = valid_q[i] && (addr_q[i] == lookup_addr_i[p]);
      end
    end
  end

  // A fill writes a word that no other line holds, so a lookup matches one line at most
  fill_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && !flush_i |-> !fill_elsewhere);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    lookup_one_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(lookup_match[p]) <= 1);
  end

endmodule

bind pgo_own_cache pgo_own_cache_checker #(
    .ENTRIES(ENTRIES),
    .PORTS  (PORTS)
) u_own_cache_checker (.*);
