// Assertion start for a coverage build that begins from a random state

// In the coverage build every variable starts random at time zero, the testbench inputs
// included, whereas the simulator of make test leaves those inputs unknown. A clock edge at
// time zero can then find reset released over random state. We hold the assertions off
// until a later edge finds the unit in reset.
module pgo_coverage_start (
    input logic clk_i,
    input logic rst_ni
);

  logic started_q = 1'b0;

  initial $assertoff;

  always @(posedge clk_i) begin
    if (!started_q && !rst_ni && ($time != 0)) begin
      started_q <= 1'b1;
      $asserton;
    end
  end

endmodule

bind `COVERAGE_START_UNIT pgo_coverage_start u_coverage_start (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
