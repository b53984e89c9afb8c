// Behavioral model of the kit's 256x32 dual-port SRAM macro for gate-level runs.
// Each port reads, writes under its bit mask, or writes through, on its own
// clock edge. BIST mode is not modelled: the design ties it off, and the model
// turns any unknown or enabled BIST input into unknown read data. Both ports
// write one array, so plain always blocks are used. A read and a write of one
// word on the two ports in one cycle are not detected here. The RAM wrapper's
// behavioral model returns unknown data for them in RTL runs.

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  localparam int unsigned WORDS = 256;

  logic [31:0] memory_q[WORDS];

  // Port A
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0 || A_DLY !== 1'b1) begin
      A_DOUT <= 'x;
    end else if (A_MEN === 1'b1) begin
      if (A_WEN === 1'b1) begin
        memory_q[A_ADDR] <= (memory_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end
      if (A_REN === 1'b1) begin
        A_DOUT <= A_WEN === 1'b1 ? (memory_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM) : memory_q[A_ADDR];
      end else if (A_REN !== 1'b0 || A_WEN !== 1'b1 && A_WEN !== 1'b0) begin
        A_DOUT <= 'x;
      end
    end else if (A_MEN !== 1'b0) begin
      A_DOUT <= 'x;
    end
  end

  // Port B
  always @(posedge B_CLK) begin
    if (B_BIST_EN !== 1'b0 || B_DLY !== 1'b1) begin
      B_DOUT <= 'x;
    end else if (B_MEN === 1'b1) begin
      if (B_WEN === 1'b1) begin
        memory_q[B_ADDR] <= (memory_q[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      end
      if (B_REN === 1'b1) begin
        B_DOUT <= B_WEN === 1'b1 ? (memory_q[B_ADDR] & ~B_BM) | (B_DIN & B_BM) : memory_q[B_ADDR];
      end else if (B_REN !== 1'b0 || B_WEN !== 1'b1 && B_WEN !== 1'b0) begin
        B_DOUT <= 'x;
      end
    end else if (B_MEN !== 1'b0) begin
      B_DOUT <= 'x;
    end
  end

endmodule
