// Round-robin arbiter that holds its grant while the granted request waits for ready

module pgo_ptw_arb #(
    parameter int unsigned REQUESTERS = 4,
    localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [REQUESTERS-1:0] req_i,
    input  logic                  ready_i,
    output logic                  valid_o,
    output logic [REQUESTERS-1:0] grant_o,
    output logic [   INDEX_W-1:0] index_o
);

  localparam int unsigned PADDED = 1 << INDEX_W;

  logic [ PADDED-1:0] req_padded;
  logic [INDEX_W-1:0] last_q;
  logic               hold_q;
  logic [INDEX_W-1:0] hold_index_q;
  logic [INDEX_W-1:0] pick;
  logic               found_after;
  logic [INDEX_W-1:0] pick_after;
  logic               found_any;
  logic [INDEX_W-1:0] pick_any;

  // Next requester after the last grant, wrapping to the lowest
  always_comb begin
    found_after = 1'b0;
    pick_after  = '0;
    found_any   = 1'b0;
    pick_any    = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (req_i[i] && !found_any) begin
        found_any = 1'b1;
        pick_any  = INDEX_W'(i);
      end
      if (req_i[i] && !found_after && (INDEX_W'(i) > last_q)) begin
        found_after = 1'b1;
        pick_after  = INDEX_W'(i);
      end
    end
  end

  always_comb begin
    req_padded = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      req_padded[i] = req_i[i];
    end
  end

  assign pick       = (hold_q && req_padded[hold_index_q]) ? hold_index_q : (found_after ? pick_after : pick_any);
  assign valid_o = |req_i;
  assign index_o = pick;

  always_comb begin
    grant_o = '0;
    if (valid_o) begin
      grant_o[pick] = 1'b1;
    end
  end

  // Grant state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q       <= '0;
      hold_q       <= 1'b0;
      hold_index_q <= '0;
    end else begin
      if (valid_o && ready_i) begin
        last_q <= pick;
      end
      hold_q <= valid_o && !ready_i;
      if (valid_o) begin
        hold_index_q <= pick;
      end
    end
  end

endmodule
