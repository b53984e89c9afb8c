// Invariants of the miss-queue proof on the queue's own registers

module pgo_missq_props
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input mq_state_e [MISS_QUEUE_DEPTH-1:0] state_q,
    input mq_entry_t [MISS_QUEUE_DEPTH-1:0] entry_q,
    input logic                             hold_q,
    input logic      [      MQ_INDEX_W-1:0] hold_index_q,
    input logic                             forward_q,
    input logic      [      MQ_INDEX_W-1:0] forward_index_q,
    input logic                             walk_taken,
    input logic      [      MQ_INDEX_W-1:0] walk_index
);

  // Entries whose slots are still to be answered
  logic [MISS_QUEUE_DEPTH-1:0] live;

  always_comb begin
    for (int index = 0; index < MISS_QUEUE_DEPTH; index++) begin
      live[index] = (state_q[index] == MQ_WAIT) || (state_q[index] == MQ_WALK)
                    || (forward_q && (forward_index_q == MQ_INDEX_W'(index)));
    end
  end

  hold_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_q |-> state_q[hold_index_q] == MQ_WAIT);

  walk_from_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_taken |-> state_q[walk_index] == MQ_WAIT);

  forward_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    forward_q |-> state_q[forward_index_q] == MQ_DONE);

  // Two live entries never ask for the same page in the same context, so a completion
  // answers every slot waiting for its page
  for (genvar index = 0; index < MISS_QUEUE_DEPTH; index++) begin : g_entry
    for (genvar other = index + 1; other < MISS_QUEUE_DEPTH; other++) begin : g_other
      live_pages_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        live[index] && live[other] |->
          (entry_q[index].vpn != entry_q[other].vpn) || (entry_q[index].ctx != entry_q[other].ctx));
    end
  end

endmodule

bind pgo_l2_missq pgo_missq_props u_missq_props (.*);
