// First-level TLB with one or two lookup ports
//
// A request accepted in cycle t is compared with every entry and with this cycle's L2 hits in
// t, and a hit that passes its permission check is loaded into the port's response register in
// t, tagged from the TLB's own copy of the epochs. Everything else takes a miss slot, whose
// answer loads the same register later. Ready is a register too, loaded low for every cycle in
// which a slot may load the response register, so a hit and a slot answer never meet.

module pgo_l1_tlb
  import pgo_pkg::*;
#(
    parameter int unsigned ENTRIES  = 32,
    parameter int unsigned SLOTS    = 4,
    parameter int unsigned PORTS    = 1,
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned WRITES   = 1,
    parameter bit          IS_DTLB  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Core ports
    input  logic        [PORTS-1:0] core_tlb_valid_i,
    output logic        [PORTS-1:0] tlb_core_ready_o,
    input  xlate_req_t  [PORTS-1:0] core_tlb_req_i,
    output logic        [PORTS-1:0] tlb_core_resp_valid_o,
    output xlate_resp_t [PORTS-1:0] tlb_core_resp_o,

    input csr_state_t regs_tlb_csr_i,

    // Outstanding limit
    input logic epoch_tlb_accept_i,

    // Clears
    input logic   epoch_bump_valid_i,
    input bump_t  epoch_bump_i,
    input logic   sdn_inval_valid_i,
    input inval_t sdn_inval_i,
    input logic   l2_sdn_inval_ready_i,

    // Second level
    output logic            [CHANNELS-1:0] tlb_l2_req_valid_o,
    input  logic            [CHANNELS-1:0] l2_tlb_req_ready_i,
    output l2_req_t         [CHANNELS-1:0] tlb_l2_req_o,
    input  logic            [         1:0] l2_tlb_compare_valid_i,
    input  l2_slot_t        [         1:0] l2_tlb_compare_i,
    input  logic            [         1:0] l2_tlb_lookup_valid_i,
    input  l2_lookup_resp_t [         1:0] l2_tlb_lookup_resp_i,
    input  logic                           l2_tlb_announce_valid_i,
    input  l2_slots_t                      l2_tlb_announce_i,
    input  logic                           l2_tlb_walk_valid_i,
    input  l2_walk_resp_t                  l2_tlb_walk_resp_i,
    input  logic                           l2_tlb_wake_valid_i,
    input  l2_slot_t                       l2_tlb_wake_i,

    // Violation log
    output logic        [PORTS-1:0] tlb_fault_log_valid_o,
    output log_record_t [PORTS-1:0] tlb_fault_log_o,

    // Walk results in the miss slots not yet answered
    output logic tlb_epoch_busy_o
);

  logic inval_taken;

  assign inval_taken = sdn_inval_valid_i && l2_sdn_inval_ready_i;

  // Lookup stage
  logic       [PORTS-1:0][VPN_W-1:0] lookup_vpn;
  xlate_ctx_t [PORTS-1:0]            lookup_ctx;
  logic       [PORTS-1:0]            lookup_in_range;
  logic       [PORTS-1:0]            lookup_hit;
  logic       [PORTS-1:0]            lookup_allowed;
  tlb_entry_t [PORTS-1:0]            lookup_entry;
  access_e    [PORTS-1:0]            lookup_access;
  logic       [PORTS-1:0]            lookup_hlvx;
  logic       [PORTS-1:0]            lookup_pass;
  logic       [PORTS-1:0]            accept;
  logic       [PORTS-1:0]            hit_accept;
  logic       [PORTS-1:0]            alloc_valid;
  logic       [PORTS-1:0]            alloc_force_walk;
  logic       [PORTS-1:0]            lookup_touch;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      lookup_ctx[p] = make_ctx(regs_tlb_csr_i, core_tlb_req_i[p].virt, core_tlb_req_i[p].priv);
      lookup_vpn[p] = vpn_of(core_tlb_req_i[p].vaddr);
      lookup_access[p] = core_tlb_req_i[p].access;
      lookup_hlvx[p] = core_tlb_req_i[p].hlvx;
      lookup_in_range[p] = vaddr_in_range(core_tlb_req_i[p].vaddr, lookup_ctx[p]);
      lookup_pass[p] = lookup_in_range[p] && lookup_allowed[p];
      accept[p] = core_tlb_valid_i[p] && tlb_core_ready_o[p];
      hit_accept[p] = accept[p] && lookup_pass[p];
      alloc_valid[p] = accept[p] && !lookup_pass[p];
      alloc_force_walk[p] = lookup_hit[p];
      lookup_touch[p] = accept[p] && lookup_in_range[p] && lookup_hit[p];
    end
  end

  // L2 hits of this cycle and the walk fill waiting to be written, compared with the lookups
  // as entries. A walk answer leaves a cycle before its fill is written, so a request of its
  // page in the next cycle must still hit.
  logic             pending_valid;
  tlb_entry_t       pending_entry;
  logic       [2:0] arrive_valid;
  tlb_entry_t [2:0] arrive_entry;

  always_comb begin
    arrive_valid[2] = pending_valid && !epoch_bump_valid_i && !inval_taken;
    arrive_entry[2] = pending_entry;
    for (int l = 0; l < 2; l++) begin
      arrive_valid[l] = l2_tlb_lookup_valid_i[l] && (l2_tlb_lookup_resp_i[l].dtlb == IS_DTLB)
                     && (l2_tlb_lookup_resp_i[l].status == L2_HIT) && !epoch_bump_valid_i
                     && !inval_taken;
      arrive_entry[l] = l2_tlb_lookup_resp_i[l].entry;
    end
  end

  // Entry array
  localparam int unsigned PROBES = CHANNELS + 1;

  logic       [WRITES-1:0]             write_load;
  logic       [WRITES-1:0]             write_valid;
  tlb_entry_t [WRITES-1:0]             write_entry;
  logic       [WRITES-1:0][PROBES-1:0] write_source;
  logic       [PROBES-1:0]             probe_load;
  logic       [PROBES-1:0][ VPN_W-1:0] probe_vpn;
  xlate_ctx_t [PROBES-1:0]             probe_ctx;

  pgo_l1_array #(
      .ENTRIES(ENTRIES),
      .LOOKUPS(PORTS),
      .WRITES (WRITES),
      .PROBES (PROBES)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_i          (regs_tlb_csr_i),
      .lookup_vpn_i   (lookup_vpn),
      .lookup_ctx_i   (lookup_ctx),
      .lookup_access_i(lookup_access),
      .lookup_hlvx_i  (lookup_hlvx),
      .lookup_touch_i (lookup_touch),
      .lookup_hit_o   (lookup_hit),
      .lookup_pass_o  (lookup_allowed),
      .lookup_entry_o (lookup_entry),
      .arrive_valid_i (arrive_valid),
      .arrive_entry_i (arrive_entry),
      .probe_load_i   (probe_load),
      .probe_vpn_i    (probe_vpn),
      .probe_ctx_i    (probe_ctx),
      .write_load_i   (write_load),
      .write_valid_i  (write_valid),
      .write_entry_i  (write_entry),
      .write_source_i (write_source),
      .inval_valid_i  (inval_taken),
      .inval_i        (sdn_inval_i),
      .bump_valid_i   (epoch_bump_valid_i),
      .bump_i         (epoch_bump_i)
  );

  // Miss slots and fill ports
  logic        [PORTS-1:0]                free_next;
  logic        [PORTS-1:0]                due_next;
  logic        [PORTS-1:0]                answer_valid;
  xlate_resp_t [PORTS-1:0]                answer;
  logic        [PORTS-1:0][ENCLAVE_W-1:0] answer_enclave;
  logic        [PORTS-1:0]                answer_log_valid;
  log_record_t [PORTS-1:0]                answer_log;

  pgo_l1_miss #(
      .SLOTS   (SLOTS),
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .WRITES  (WRITES),
      .IS_DTLB (IS_DTLB)
  ) u_miss (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid),
      .alloc_req_i         (core_tlb_req_i),
      .alloc_ctx_i         (lookup_ctx),
      .alloc_force_walk_i  (alloc_force_walk),
      .alloc_out_of_range_i(~lookup_in_range),
      .port_free_next_o    (free_next),
      .port_due_next_o     (due_next),
      .answer_valid_o      (answer_valid),
      .answer_o            (answer),
      .answer_enclave_o    (answer_enclave),
      .answer_log_valid_o  (answer_log_valid),
      .answer_log_o        (answer_log),
      .l2_req_valid_o      (tlb_l2_req_valid_o),
      .l2_req_ready_i      (l2_tlb_req_ready_i),
      .l2_req_o            (tlb_l2_req_o),
      .l2_compare_valid_i  (l2_tlb_compare_valid_i),
      .l2_compare_i        (l2_tlb_compare_i),
      .l2_lookup_valid_i   (l2_tlb_lookup_valid_i),
      .l2_lookup_resp_i    (l2_tlb_lookup_resp_i),
      .l2_announce_valid_i (l2_tlb_announce_valid_i),
      .l2_announce_i       (l2_tlb_announce_i),
      .l2_walk_valid_i     (l2_tlb_walk_valid_i),
      .l2_walk_resp_i      (l2_tlb_walk_resp_i),
      .l2_wake_valid_i     (l2_tlb_wake_valid_i),
      .l2_wake_i           (l2_tlb_wake_i),
      .bump_valid_i        (epoch_bump_valid_i),
      .inval_taken_i       (inval_taken),
      .inval_i             (sdn_inval_i),
      .walk_held_o         (tlb_epoch_busy_o),
      .probe_load_o        (probe_load),
      .probe_vpn_o         (probe_vpn),
      .probe_ctx_o         (probe_ctx),
      .pending_valid_o     (pending_valid),
      .pending_entry_o     (pending_entry),
      .write_load_o        (write_load),
      .write_valid_o       (write_valid),
      .write_entry_o       (write_entry),
      .write_source_o      (write_source)
  );

  // Ready register. It resets low, so a port opens in the second cycle after reset.
  logic [PORTS-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= {PORTS{epoch_tlb_accept_i}} & free_next & ~due_next;
    end
  end

  assign tlb_core_ready_o = ready_q;

  // Epoch copy, stepped by the registered bump broadcast in the cycle the epoch unit steps its
  // own, so a response is tagged without a path into the epoch unit
  logic [ENCLAVES-1:0][EPOCH_W-1:0] epoch_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_copy_q <= '0;
    end else if (epoch_bump_valid_i) begin
      epoch_copy_q[epoch_bump_i.enclave] <= epoch_copy_q[epoch_bump_i.enclave] + EPOCH_W'(1);
    end
  end

  // Response register. A hit and a slot answer never load it together, because the port's
  // ready is low whenever a slot can answer, and the checker asserts it.
  logic        [PORTS-1:0] resp_valid_d;
  xlate_resp_t [PORTS-1:0] resp_d;
  logic        [PORTS-1:0] resp_valid_q;
  xlate_resp_t [PORTS-1:0] resp_q;
  logic        [PORTS-1:0] log_valid_q;
  log_record_t [PORTS-1:0] log_q;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      resp_valid_d[p] = hit_accept[p] || answer_valid[p];
      if (hit_accept[p]) begin
        resp_d[p]                   = '0;
        resp_d[p].tag               = core_tlb_req_i[p].tag;
        resp_d[p].paddr             = entry_paddr(lookup_entry[p], core_tlb_req_i[p].vaddr);
        resp_d[p].key               = lookup_entry[p].key;
        resp_d[p].pbmt              = lookup_entry[p].pbmt;
        resp_d[p].epoch_tag.enclave = lookup_entry[p].owner;
      end else begin
        resp_d[p]                   = answer[p];
        resp_d[p].epoch_tag.enclave = answer_enclave[p];
      end
      resp_d[p].epoch_tag.epoch = epoch_copy_q[resp_d[p].epoch_tag.enclave];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= '0;
      log_valid_q  <= '0;
    end else begin
      resp_valid_q <= resp_valid_d;
      log_valid_q  <= answer_log_valid;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_resp
    always_ff @(posedge clk_i) begin
      if (resp_valid_d[p]) begin
        resp_q[p] <= resp_d[p];
      end
      if (answer_log_valid[p]) begin
        log_q[p] <= answer_log[p];
      end
    end
  end

  assign tlb_core_resp_valid_o = resp_valid_q;
  assign tlb_core_resp_o       = resp_q;
  assign tlb_fault_log_valid_o = log_valid_q;
  assign tlb_fault_log_o       = log_q;

endmodule
