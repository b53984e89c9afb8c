// Bump arbiter and drain waits of the ring node. Each local part (one per initiator's
// command and one for the shootdown started here) asks for a bump of its enclave, then waits
// until the epoch unit reports that enclave drained, which it does only once the bump has
// taken effect and the previous counter is zero. The requests and EPOCH_BUMP share the bump
// port round robin, and a taken bump serves every part waiting to bump the same enclave, as
// one bump does in the protocol model. The epoch unit takes a bump into its wait stage, parks
// it, or merges it into one already pending, so a parked bump never holds the port. EPOCH_BUMP
// completes in the cycle in which the bump that serves it is broadcast, or as soon as that bump
// is parked.

module pgo_sdn_bump
  import pgo_pkg::*;
#(
    parameter  int unsigned PARTS      = 5,
    localparam int unsigned REQUESTERS = PARTS + 1,
    localparam int unsigned MONITOR    = PARTS
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Local parts
    input  logic  [    PARTS-1:0]                ring_part_start_i,
    input  logic  [    PARTS-1:0]                ring_part_cancel_i,
    input  logic  [    PARTS-1:0][ENCLAVE_W-1:0] ring_part_enclave_i,
    output logic  [    PARTS-1:0]                part_ring_done_o,
    // EPOCH_BUMP
    input  logic                                 regs_sdn_bump_valid_i,
    input  logic  [ENCLAVE_W-1:0]                regs_sdn_bump_enclave_i,
    output logic                                 sdn_regs_bump_ready_o,
    // Epoch unit
    output logic                                 sdn_epoch_bump_valid_o,
    output logic  [ENCLAVE_W-1:0]                sdn_epoch_bump_enclave_o,
    input  logic                                 epoch_sdn_bump_ready_i,
    input  logic                                 epoch_bump_valid_i,
    input  bump_t                                epoch_bump_i,
    input  logic  [ ENCLAVES-1:0]                epoch_sdn_prev_zero_i,
    input  logic  [ ENCLAVES-1:0]                epoch_sdn_parked_i
);

  localparam int unsigned POINTER_W = $clog2(REQUESTERS);

  typedef enum logic [1:0] {
    PART_IDLE,
    PART_BUMP,
    PART_WAIT
  } part_phase_e;

  part_phase_e                                 phase_q         [PARTS];
  logic        [     PARTS-1:0][ENCLAVE_W-1:0] enclave_q;
  logic                                        bump_valid_q;
  logic        [ ENCLAVE_W-1:0]                bump_enclave_q;
  logic        [ POINTER_W-1:0]                pointer_q;
  logic                                        monitor_taken_q;

  logic        [REQUESTERS-1:0]                request;
  logic        [REQUESTERS-1:0][ENCLAVE_W-1:0] request_enclave;
  logic                                        grant_valid;
  logic        [REQUESTERS-1:0]                grant_upper;
  logic        [REQUESTERS-1:0]                grant_lower;
  logic        [REQUESTERS-1:0]                grant_hot;
  logic        [ ENCLAVE_W-1:0]                grant_enclave;
  logic        [ POINTER_W-1:0]                grant_next;
  logic                                        taken;
  logic        [     PARTS-1:0]                served;
  logic        [     PARTS-1:0]                drained;
  logic                                        monitor_parked;

  assign monitor_parked = epoch_sdn_parked_i[regs_sdn_bump_enclave_i];

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      request[p]         = phase_q[p] == PART_BUMP;
      request_enclave[p] = enclave_q[p];
    end
    request[MONITOR]         = regs_sdn_bump_valid_i && !monitor_taken_q && !monitor_parked;
    request_enclave[MONITOR] = regs_sdn_bump_enclave_i;
  end

  // Round robin from the pointer
  // Requests at or above the pointer go first, then the lowest request below it.
  always_comb begin
    logic upper_found;
    logic lower_found;
    upper_found = 1'b0;
    lower_found = 1'b0;
    grant_upper = '0;
    grant_lower = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (request[r] && (POINTER_W'(r) >= pointer_q) && !upper_found) begin
        upper_found    = 1'b1;
        grant_upper[r] = 1'b1;
      end
      if (request[r] && !lower_found) begin
        lower_found    = 1'b1;
        grant_lower[r] = 1'b1;
      end
    end
    grant_valid = lower_found;
    grant_hot   = upper_found ? grant_upper : grant_lower;
  end

  always_comb begin
    grant_enclave = '0;
    grant_next    = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      grant_enclave = grant_enclave | (grant_hot[r] ? request_enclave[r] : '0);
      if (grant_hot[r]) begin
        grant_next = (r == REQUESTERS - 1) ? '0 : POINTER_W'(r + 1);
      end
    end
  end

  // Bump port
  // The request is registered and held until taken. The epoch unit takes a bump at most
  // every other cycle, so the register costs no bump rate.
  assign taken = bump_valid_q && epoch_sdn_bump_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_valid_q   <= 1'b0;
      bump_enclave_q <= '0;
      pointer_q      <= '0;
    end else begin
      if (taken) begin
        bump_valid_q <= 1'b0;
      end else if (!bump_valid_q && grant_valid) begin
        bump_valid_q   <= 1'b1;
        bump_enclave_q <= grant_enclave;
        pointer_q      <= grant_next;
      end
    end
  end

  assign sdn_epoch_bump_valid_o   = bump_valid_q;
  assign sdn_epoch_bump_enclave_o = bump_enclave_q;

  // EPOCH_BUMP
  // The write is served by the first bump of its enclave taken while it waits, from any
  // requester, and completes when that bump is broadcast. A bump taken for the enclave is
  // never broadcast in the cycle it is taken, so the broadcast that follows is its own.
  // While the enclave has a parked bump the write completes at once and asks for nothing,
  // since the parked bump takes effect later and serves it. Holding the write there could
  // deadlock, because the parked bump may wait for accesses that the monitor's own core
  // holds behind this very write.
  logic monitor_take;

  assign monitor_take = taken && regs_sdn_bump_valid_i && !monitor_taken_q
                        && (regs_sdn_bump_enclave_i == bump_enclave_q);
  assign sdn_regs_bump_ready_o = regs_sdn_bump_valid_i
                                 && (monitor_parked
                                     || (monitor_taken_q && epoch_bump_valid_i
                                         && (epoch_bump_i.enclave == regs_sdn_bump_enclave_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitor_taken_q <= 1'b0;
    end else if (sdn_regs_bump_ready_o) begin
      monitor_taken_q <= 1'b0;
    end else if (monitor_take) begin
      monitor_taken_q <= 1'b1;
    end
  end

  // Parts
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      served[p]  = taken && (phase_q[p] == PART_BUMP) && (enclave_q[p] == bump_enclave_q);
      drained[p] = (phase_q[p] == PART_WAIT) && epoch_sdn_prev_zero_i[enclave_q[p]];
    end
  end

  assign part_ring_done_o = drained;

  // The drained flag is low from the cycle after the bump is taken until the current counter
  // has moved into the previous one and that has emptied.
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[p]   <= PART_IDLE;
        enclave_q[p] <= '0;
      end else begin
        if (ring_part_start_i[p]) begin
          phase_q[p]   <= PART_BUMP;
          enclave_q[p] <= ring_part_enclave_i[p];
        end else if (ring_part_cancel_i[p]) begin
          phase_q[p] <= PART_IDLE;
        end else begin
          case (phase_q[p])
            PART_BUMP: begin
              if (served[p]) begin
                phase_q[p] <= PART_WAIT;
              end
            end
            PART_WAIT: begin
              if (drained[p]) begin
                phase_q[p] <= PART_IDLE;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

endmodule
