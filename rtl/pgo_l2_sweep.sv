// Invalidation engine of the SRAM array. A command without address, ASID or VMID
// clears every valid bit in the cycle it is taken. An address command probes the
// two sets that can hold the page, unless fragments of larger stage-1 leaves may
// be cached, and every other command sweeps all sets, two a cycle on the RAM ports
// that lookups leave free. The sets of the next two steps are registered, so that
// the port grant drives them onto the macros directly. While a probe or sweep runs,
// lookups must not hit an entry that the command covers, so the compare stage masks
// such entries.

module pgo_l2_sweep
  import pgo_pkg::*;
  import pgo_l2_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Command
    input  logic                                    sdn_inval_valid_i,
    input  inval_t                                  sdn_inval_i,
    output logic                                    l2_sdn_inval_ready_o,
    output logic                                    l2_sdn_inval_busy_o,
    output logic                                    flush_o,
    // Fragment of a larger stage-1 leaf written into the array
    input  logic                                    fragment_fill_i,
    // Hit masking while active
    output logic                                    block_valid_o,
    output inval_t                                  block_inval_o,
    // Next two steps, and the RAM ports given to them
    output logic       [L2_PORTS-1:0]               step_valid_o,
    output logic       [L2_PORTS-1:0][L2_SET_W-1:0] step_set_o,
    input  logic       [L2_PORTS-1:0]               port_use_i,
    // Read results
    input  logic       [L2_PORTS-1:0][ L2_WAYS-1:0] port_valid_i,
    input  tlb_entry_t [L2_PORTS-1:0][ L2_WAYS-1:0] port_entry_i,
    output logic       [L2_PORTS-1:0][ L2_WAYS-1:0] sweep_clear_o
);

  localparam int unsigned STEP_W = L2_SET_W + 1;
  localparam logic [STEP_W-1:0] SWEEP_SETS = STEP_W'(L2_SETS);
  localparam logic [STEP_W-1:0] PROBE_SETS = STEP_W'(2);

  logic                  running_q;
  logic                  active_q;
  logic                  sweep_q;
  logic                  fragment_q;
  inval_t                inval_q;
  logic   [  STEP_W-1:0] count_q;
  logic   [L2_PORTS-1:0] read_q;

  logic                  taken;
  logic                  flush_kind;
  logic                  probe_kind;

  assign l2_sdn_inval_ready_o = running_q && !active_q;
  assign l2_sdn_inval_busy_o = active_q;
  assign taken = sdn_inval_valid_i && l2_sdn_inval_ready_o;
  assign flush_kind = !sdn_inval_i.addr_valid && !sdn_inval_i.asid_valid && !sdn_inval_i.vmid_valid;
  assign probe_kind = sdn_inval_i.addr_valid && !sdn_inval_i.g_stage && !fragment_q;
  assign flush_o = taken && flush_kind;
  assign block_valid_o = active_q;
  assign block_inval_o = inval_q;

  // Set sequence
  logic [STEP_W-1:0] total;
  logic [STEP_W-1:0] count_next;
  logic [STEP_W-1:0] used;

  function automatic logic [L2_SET_W-1:0] step_set(logic sweep, logic [STEP_W-1:0] step,
                                                   logic [L2_SET_W+3:0] vpn);
    logic [L2_SET_W-1:0] set;
    if (sweep) begin
      set = step[L2_SET_W-1:0];
    end else if (step == '0) begin
      set = vpn[0+:L2_SET_W];
    end else begin
      set = vpn[4+:L2_SET_W];
    end
    return set;
  endfunction

  assign total = sweep_q ? SWEEP_SETS : PROBE_SETS;

  always_comb begin
    used = '0;
    for (int port = 0; port < L2_PORTS; port++) begin
      used = used + STEP_W'(port_use_i[port]);
    end
    count_next = count_q + used;
  end

  // Steps of the next cycle, from the command taken now or the count after this cycle's reads
  logic [L2_PORTS-1:0]               step_valid_q;
  logic [L2_PORTS-1:0][L2_SET_W-1:0] step_set_q;
  logic [L2_PORTS-1:0]               step_valid_next;
  logic [L2_PORTS-1:0][L2_SET_W-1:0] step_set_next;

  always_comb begin
    logic                next_sweep;
    logic [  STEP_W-1:0] next_total;
    logic [  STEP_W-1:0] next_count;
    logic [L2_SET_W+3:0] next_vpn;
    logic                next_active;
    if (taken && !flush_kind) begin
      next_active = 1'b1;
      next_sweep  = !probe_kind;
      next_count  = '0;
      next_vpn    = sdn_inval_i.vpn[L2_SET_W+3:0];
    end else begin
      next_active = active_q;
      next_sweep  = sweep_q;
      next_count  = count_next;
      next_vpn    = inval_q.vpn[L2_SET_W+3:0];
    end
    next_total = next_sweep ? SWEEP_SETS : PROBE_SETS;
    for (int step = 0; step < L2_PORTS; step++) begin
      step_valid_next[step] = next_active && ((next_count + STEP_W'(step)) < next_total);
      step_set_next[step]   = step_set(next_sweep, next_count + STEP_W'(step), next_vpn);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= '0;
      step_set_q   <= '0;
    end else begin
      step_valid_q <= step_valid_next;
      step_set_q   <= step_set_next;
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_set_o   = step_set_q;

  // Compare and clear
  always_comb begin
    for (int port = 0; port < L2_PORTS; port++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        sweep_clear_o[port][way] = read_q[port] && port_valid_i[port][way] &&
            inval_match(port_entry_i[port][way], inval_q);
      end
    end
  end

  // The command stays active through the cycle that compares its last sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      active_q   <= 1'b0;
      sweep_q    <= 1'b0;
      fragment_q <= 1'b0;
      inval_q    <= '0;
      count_q    <= '0;
      read_q     <= '0;
    end else begin
      running_q <= 1'b1;
      read_q    <= port_use_i;
      if (taken && !flush_kind) begin
        active_q <= 1'b1;
        sweep_q  <= !probe_kind;
        inval_q  <= sdn_inval_i;
        count_q  <= '0;
      end else if (active_q) begin
        count_q <= count_next;
        if (count_q == total) begin
          active_q <= 1'b0;
        end
      end
      if (flush_o) begin
        fragment_q <= 1'b0;
      end else if (fragment_fill_i) begin
        fragment_q <= 1'b1;
      end
    end
  end

endmodule
