// Dual-port RAM with per-bit write mask, one read or write per port and cycle.
// Read data appears after the clock edge that takes the address and holds until
// the next read on that port. A read and a write of one word on the two ports in
// one cycle are not allowed (the macros resolve no such conflict).

module pgo_ram_2p #(
    parameter  int unsigned WIDTH  = 576,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    // Port A
    input  logic              a_enable_i,
    input  logic              a_write_i,
    input  logic [ADDR_W-1:0] a_addr_i,
    input  logic [ WIDTH-1:0] a_wdata_i,
    input  logic [ WIDTH-1:0] a_wmask_i,
    output logic [ WIDTH-1:0] a_rdata_o,
    // Port B
    input  logic              b_enable_i,
    input  logic              b_write_i,
    input  logic [ADDR_W-1:0] b_addr_i,
    input  logic [ WIDTH-1:0] b_wdata_i,
    input  logic [ WIDTH-1:0] b_wmask_i,
    output logic [ WIDTH-1:0] b_rdata_o
);

`ifdef PGO_SRAM_MACROS

  // 256x32 dual-port macros side by side
  localparam int unsigned MACRO_W = 32;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned PADDED_W = MACROS * MACRO_W;

  logic [PADDED_W-1:0] a_wdata_padded;
  logic [PADDED_W-1:0] a_wmask_padded;
  logic [PADDED_W-1:0] a_rdata_padded;
  logic [PADDED_W-1:0] b_wdata_padded;
  logic [PADDED_W-1:0] b_wmask_padded;
  logic [PADDED_W-1:0] b_rdata_padded;

  // Padding bits beyond WIDTH are written as zero and never masked in
  always_comb begin
    a_wdata_padded            = '0;
    a_wmask_padded            = '0;
    b_wdata_padded            = '0;
    b_wmask_padded            = '0;
    a_wdata_padded[WIDTH-1:0] = a_wdata_i;
    a_wmask_padded[WIDTH-1:0] = a_wmask_i;
    b_wdata_padded[WIDTH-1:0] = b_wdata_i;
    b_wmask_padded[WIDTH-1:0] = b_wmask_i;
  end
  assign a_rdata_o = a_rdata_padded[WIDTH-1:0];
  assign b_rdata_o = b_rdata_padded[WIDTH-1:0];

  if (DEPTH != MACRO_DEPTH) begin : gen_depth_check
    $error("pgo_ram_2p: the macro mapping covers 256 words only");
  end

  // BIST inputs are tied off and the delay setting is tied high as the macro requires
  for (genvar m = 0; m < MACROS; m++) begin : gen_macro
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (a_enable_i),
        .A_WEN      (a_write_i),
        .A_REN      (!a_write_i),
        .A_ADDR     (a_addr_i),
        .A_DIN      (a_wdata_padded[m*MACRO_W+:MACRO_W]),
        .A_DLY      (1'b1),
        .A_DOUT     (a_rdata_padded[m*MACRO_W+:MACRO_W]),
        .A_BM       (a_wmask_padded[m*MACRO_W+:MACRO_W]),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk_i),
        .B_MEN      (b_enable_i),
        .B_WEN      (b_write_i),
        .B_REN      (!b_write_i),
        .B_ADDR     (b_addr_i),
        .B_DIN      (b_wdata_padded[m*MACRO_W+:MACRO_W]),
        .B_DLY      (1'b1),
        .B_DOUT     (b_rdata_padded[m*MACRO_W+:MACRO_W]),
        .B_BM       (b_wmask_padded[m*MACRO_W+:MACRO_W]),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end

`else

  // Behavioral model
  logic [WIDTH-1:0] memory_q   [DEPTH];
  logic             a_conflict;
  logic             b_conflict;

  // A read of a word that the other port writes in the same cycle returns X,
  // as the macro gives no defined value there.
  assign a_conflict = a_enable_i && b_enable_i && b_write_i && (a_addr_i == b_addr_i);
  assign b_conflict = a_enable_i && b_enable_i && a_write_i && (a_addr_i == b_addr_i);

  always_ff @(posedge clk_i) begin
    if (a_enable_i && a_write_i) begin
      memory_q[a_addr_i] <= (memory_q[a_addr_i] & ~a_wmask_i) | (a_wdata_i & a_wmask_i);
    end
    if (b_enable_i && b_write_i) begin
      memory_q[b_addr_i] <= (memory_q[b_addr_i] & ~b_wmask_i) | (b_wdata_i & b_wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_enable_i && !a_write_i) begin
      a_rdata_o <= a_conflict ? 'x : memory_q[a_addr_i];
    end
    if (b_enable_i && !b_write_i) begin
      b_rdata_o <= b_conflict ? 'x : memory_q[b_addr_i];
    end
  end

`endif

endmodule
