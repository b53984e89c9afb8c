// Completion slot of one miss-queue index
//
// The slot takes a walk from its walker, checks the data page with the ownership checker and then
// waits for the response port. It builds the walk result in two steps, when it takes the walk and
// when the check answers, so that the response port only selects a registered result. A walk that
// an invalidation or bump covers here, or that comes marked stale from its walker, is sent back to
// a walker from the start, once its check has answered. A fault taken while a bump waits is held
// back until the bump is done, so that only results checked before the wait keep it waiting.

module pgo_ptw_complete
  import pgo_pkg::*;
  import pgo_ptw_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk from a walker
    input  logic       walker_slot_valid_i,
    input  handover_t  walker_slot_i,
    input  logic       walker_slot_stale_i,
    input  logic       ptw_slot_stale_i,
    input  logic       epoch_slot_hold_i,
    output xlate_ctx_t slot_ptw_ctx_o,

    // Data page check
    output logic      slot_own_req_valid_o,
    output own_req_t  slot_own_req_o,
    input  logic      own_slot_req_grant_i,
    input  logic      own_slot_resp_valid_i,
    input  own_resp_t own_slot_resp_i,

    // Walk again after a stale completion
    output logic      slot_restart_valid_o,
    output walk_req_t slot_restart_req_o,
    input  logic      ptw_slot_restart_grant_i,

    // Result to the response port
    output logic         slot_resp_valid_o,
    input  logic         ptw_slot_resp_grant_i,
    output walk_result_t slot_result_o,
    output logic         slot_busy_o,
    output logic         slot_ready_o
);

  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_CHECK      = 3'd1,
    SLOT_CHECK_WAIT = 3'd2,
    SLOT_RESPOND    = 3'd3,
    SLOT_RESTART    = 3'd4,
    SLOT_WALKING    = 3'd5,
    SLOT_HELD       = 3'd6
  } slot_state_e;

  localparam logic [READ_TAG_W-1:0] TAG = READ_TAG_W'(WALKERS + INDEX);

  slot_state_e              state_q;
  slot_state_e              state_d;
  logic                     stale_q;
  logic                     stale_seen;
  logic                     take;
  logic         [VPN_W-1:0] vpn_q;
  xlate_ctx_t               ctx_q;
  walk_result_t             result_q;
  logic                     own_take;

  assign stale_seen = stale_q || ptw_slot_stale_i;
  assign take       = walker_slot_valid_i && ((state_q == SLOT_FREE) || (state_q == SLOT_WALKING));
  assign own_take   = (state_q == SLOT_CHECK_WAIT) && own_slot_resp_valid_i;

  always_comb begin
    state_d = state_q;
    case (state_q)
      SLOT_FREE, SLOT_WALKING: begin
        if (walker_slot_valid_i && walker_slot_stale_i) begin
          state_d = SLOT_RESTART;
        end else if (walker_slot_valid_i && walker_slot_i.fault) begin
          state_d = epoch_slot_hold_i ? SLOT_HELD : SLOT_RESPOND;
        end else if (walker_slot_valid_i) begin
          state_d = SLOT_CHECK;
        end
      end
      SLOT_HELD: begin
        if (stale_seen) begin
          state_d = SLOT_RESTART;
        end else if (!epoch_slot_hold_i) begin
          state_d = SLOT_RESPOND;
        end
      end
      SLOT_CHECK: begin
        if (own_slot_req_grant_i) begin
          state_d = SLOT_CHECK_WAIT;
        end
      end
      SLOT_CHECK_WAIT: begin
        if (own_slot_resp_valid_i) begin
          state_d = stale_seen ? SLOT_RESTART : SLOT_RESPOND;
        end
      end
      SLOT_RESPOND: begin
        if (stale_seen) begin
          state_d = SLOT_RESTART;
        end else if (ptw_slot_resp_grant_i) begin
          state_d = SLOT_FREE;
        end
      end
      SLOT_RESTART: begin
        if (ptw_slot_restart_grant_i) begin
          state_d = SLOT_WALKING;
        end
      end
      default: begin
        state_d = SLOT_FREE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SLOT_FREE;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_seen && ((state_q == SLOT_CHECK) || (state_q == SLOT_CHECK_WAIT))
                 && (state_d != SLOT_RESTART);
    end
  end

  // Walk and its result
  always_ff @(posedge clk_i) begin
    if (take) begin
      vpn_q    <= walker_slot_i.req.vpn;
      ctx_q    <= walker_slot_i.req.ctx;
      result_q <= walk_result(walker_slot_i);
    end else if (own_take) begin
      result_q <= own_result(result_q, own_slot_resp_i);
    end
  end

  assign slot_own_req_valid_o     = state_q == SLOT_CHECK;
  assign slot_own_req_o.tag       = TAG;
  assign slot_own_req_o.ppn       = result_q.entry.ppn;
  assign slot_own_req_o.enclave   = ctx_q.enclave;
  assign slot_own_req_o.kind      = CHECK_DATA;

  assign slot_restart_valid_o     = state_q == SLOT_RESTART;
  // Only walks of this slot's own queue index reach it, so the index is not stored.
  assign slot_restart_req_o.index = MQ_INDEX_W'(INDEX);
  assign slot_restart_req_o.vpn   = vpn_q;
  assign slot_restart_req_o.ctx   = ctx_q;

  assign slot_ptw_ctx_o           = ctx_q;

  // A result in SLOT_RESPOND has its data page checked, or needs no check
  assign slot_ready_o             = state_q == SLOT_RESPOND;
  assign slot_resp_valid_o        = slot_ready_o;
  assign slot_result_o            = result_q;
  assign slot_busy_o              = state_q != SLOT_FREE;

endmodule
