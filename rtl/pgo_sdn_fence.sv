// Fence sequencer. Fences from the core wait in a small queue and are carried out one at a
// time in order. A fence that invalidates is sent to the arrays as one inval_t command and is
// done in the first cycle after the command was taken in which the L2 is no longer busy,
// since the L2 raises busy only in the cycle after it takes a command. sfence.w.inval and
// sfence.inval.ir invalidate nothing and are done as soon as they reach the head.

module pgo_sdn_fence
  import pgo_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Core
    input  logic       core_fence_valid_i,
    output logic       core_fence_ready_o,
    input  fence_req_t core_fence_req_i,
    output logic       core_fence_done_o,
    // Arrays
    output logic       sdn_inval_valid_o,
    output inval_t     sdn_inval_o,
    input  logic       l2_sdn_inval_ready_i,
    input  logic       l2_sdn_inval_busy_i
);

  localparam int unsigned FENCE_DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(FENCE_DEPTH);
  localparam int unsigned FILL_W = $clog2(FENCE_DEPTH + 1);

  typedef struct packed {
    logic   invalidates;
    inval_t inval;
  } fence_entry_t;

  typedef enum logic {
    FENCE_ISSUE,
    FENCE_DRAIN
  } fence_state_e;

  // Invalidation command of a fence
  function automatic fence_entry_t fence_entry(fence_req_t req);
    fence_entry_t entry;
    entry = '0;
    entry.invalidates = 1'b1;
    case (req.kind)
      FENCE_SFENCE_VMA, FENCE_SINVAL_VMA, FENCE_HFENCE_VVMA, FENCE_HINVAL_VVMA: begin
        entry.inval.virt       = req.virt || (req.kind == FENCE_HFENCE_VVMA)
                                 || (req.kind == FENCE_HINVAL_VVMA);
        entry.inval.addr_valid = req.addr_valid;
        entry.inval.vpn = req.addr_valid ? vpn_of(req.addr) : '0;
        entry.inval.asid_valid = req.id_valid;
        entry.inval.asid = req.id_valid ? req.id : '0;
        entry.inval.vmid_valid = entry.inval.virt;
        entry.inval.vmid = entry.inval.virt ? req.vmid : '0;
      end
      FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA: begin
        entry.inval.virt       = 1'b1;
        entry.inval.g_stage    = 1'b1;
        entry.inval.vmid_valid = req.id_valid;
        entry.inval.vmid       = req.id_valid ? req.id[VMID_W-1:0] : '0;
      end
      default: begin
        entry.invalidates = 1'b0;
      end
    endcase
    return entry;
  endfunction

  fence_entry_t               entry_q    [FENCE_DEPTH];
  logic         [INDEX_W-1:0] head_q;
  logic         [INDEX_W-1:0] tail_q;
  logic         [ FILL_W-1:0] fill_q;
  fence_state_e               state_q;

  fence_entry_t               head;
  logic                       push;
  logic                       pop;
  logic                       taken;
  logic                       head_done;
  logic                       drain_done;

  assign head = entry_q[head_q];

  // Gated by the reset itself, which is released synchronously, so the port is open from
  // the first cycle after reset
  assign core_fence_ready_o = rst_ni && (fill_q != FILL_W'(FENCE_DEPTH));
  assign push = core_fence_valid_i && core_fence_ready_o;

  // Head of the queue
  assign sdn_inval_valid_o = (state_q == FENCE_ISSUE) && (fill_q != '0) && head.invalidates;
  assign sdn_inval_o = head.inval;
  assign taken = sdn_inval_valid_o && l2_sdn_inval_ready_i;
  assign head_done = (state_q == FENCE_ISSUE) && (fill_q != '0) && !head.invalidates;
  assign drain_done = (state_q == FENCE_DRAIN) && !l2_sdn_inval_busy_i;
  assign pop = taken || head_done;

  assign core_fence_done_o = head_done || drain_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      fill_q  <= '0;
      state_q <= FENCE_ISSUE;
    end else begin
      if (push) begin
        tail_q <= tail_q + INDEX_W'(1);
      end
      if (pop) begin
        head_q <= head_q + INDEX_W'(1);
      end
      if (push && !pop) begin
        fill_q <= fill_q + FILL_W'(1);
      end else if (pop && !push) begin
        fill_q <= fill_q - FILL_W'(1);
      end
      if (taken) begin
        state_q <= FENCE_DRAIN;
      end else if (drain_done) begin
        state_q <= FENCE_ISSUE;
      end
    end
  end

  // Queue payload, written only behind a valid fill count
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= fence_entry(core_fence_req_i);
    end
  end

endmodule
