// Answers of the miss slots of a first-level TLB
//
// We give at most one answer per port and cycle, and it loads the port's response register in
// this cycle. An L2 hit in its answer cycle goes first, then the finished slots (held L2 hits
// ahead of the rest), then a walk result, each group oldest first, and the slot that may take
// a new result is chosen from registered state. A slot behind an older one of its page takes
// no part. A finished slot keeps the raw result, so the permission check and fault coding of
// a waiting answer run here, from registers, when it leaves. A new result runs them at once.

module pgo_l1_answer
  import pgo_pkg::*;
#(
    parameter  int unsigned SLOTS   = 4,
    parameter  int unsigned PORTS   = 1,
    parameter  bit          IS_DTLB = 1'b0,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned PORT_W  = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    // Registered slot state
    input logic         [SLOTS-1:0]             slot_done_i,
    input logic         [SLOTS-1:0]             behind_i,
    input logic         [SLOTS-1:0]             done_stale_i,
    input logic         [SLOTS-1:0]             held_hit_i,
    input logic         [SLOTS-1:0]             lookup_group_i,
    input logic         [SLOTS-1:0]             walk_group_i,
    input logic         [SLOTS-1:0][SLOT_W-1:0] source_i,
    input logic         [SLOTS-1:0][PORT_W-1:0] port_i,
    input logic         [SLOTS-1:0][ SLOTS-1:0] older_i,
    input xlate_req_t   [SLOTS-1:0]             req_i,
    input xlate_ctx_t   [SLOTS-1:0]             ctx_i,
    input logic         [SLOTS-1:0]             out_of_range_i,
    input walk_result_t [SLOTS-1:0]             done_result_i,

    // Results arriving in this cycle
    input logic            [      1:0] l2_lookup_valid_i,
    input l2_lookup_resp_t [      1:0] l2_lookup_resp_i,
    input walk_result_t                l2_walk_result_i,
    input logic            [SLOTS-1:0] slot_stale_i,
    input logic            [SLOTS-1:0] walk_stale_i,

    output logic [SLOTS-1:0] answered_o,

    // Epoch copy of the TLB
    input logic [ENCLAVES-1:0][EPOCH_W-1:0] epoch_copy_i,

    output logic        [PORTS-1:0]                answer_valid_o,
    output xlate_resp_t [PORTS-1:0]                answer_o,
    output logic        [PORTS-1:0][ENCLAVE_W-1:0] answer_enclave_o,
    output logic        [PORTS-1:0][  EPOCH_W-1:0] answer_epoch_o,
    output logic        [PORTS-1:0]                answer_log_valid_o,
    output log_record_t [PORTS-1:0]                answer_log_o
);

  // Finished answer of one slot
  typedef struct packed {
    logic                 fault;
    logic [CAUSE_W-1:0]   cause;
    logic [PA_W-1:0]      paddr;
    logic [KEY_W-1:0]     key;
    pbmt_e                pbmt;
    logic                 gpa_valid;
    logic [GPA_W-1:0]     gpa;
    logic                 implicit;
    logic [ENCLAVE_W-1:0] enclave;
    logic                 log_valid;
    logic [ENCLAVE_W-1:0] owner;
    logic                 owned;
    own_state_e           own_state;
    logic                 table_page;
    logic                 g_stage;
  } answer_t;

  function automatic logic [SLOTS-1:0] older_column(logic [SLOT_W-1:0] slot);
    logic [SLOTS-1:0] column;
    for (int j = 0; j < SLOTS; j++) begin
      column[j] = older_i[j][slot];
    end
    return column;
  endfunction

  // Answer of a slot to a result, for its own access. An out-of-range request never goes to
  // the L2 and has no result, so its range fault is coded from the request and context alone.
  // A denial found on an L2 hit never gets here, because the slot sends it again.
  function automatic answer_t answer_of(walk_result_t outcome, logic [VA_W-1:0] vaddr,
                                        access_e access, logic hlvx, xlate_ctx_t ctx,
                                        logic out_of_range);
    answer_t      answer;
    walk_status_e check;
    walk_status_e range_status;
    logic         walk_fault;
    logic         implicit;

    check      = result_check(outcome, access, hlvx, ctx);
    walk_fault = (outcome.status != WALK_LEAF) && (check == outcome.status);
    implicit   = walk_fault && outcome.implicit;
    if (ctx.s1_mode != S1_BARE) begin
      range_status = WALK_PAGE_FAULT;
    end else if (ctx.g_mode != G_BARE) begin
      range_status = WALK_GUEST_FAULT;
    end else begin
      range_status = WALK_ACCESS_FAULT;
    end

    answer           = '0;
    answer.enclave   = ctx.enclave;
    answer.owner     = outcome.entry.owner;
    answer.owned     = outcome.entry.owned;
    answer.own_state = outcome.entry.own_state;

    if (out_of_range) begin
      answer.fault     = 1'b1;
      answer.cause     = fault_cause(range_status, access);
      answer.gpa_valid = range_status == WALK_GUEST_FAULT;
      answer.gpa       = vaddr[GPA_W-1:0];
    end else if (check == WALK_LEAF) begin
      answer.paddr   = entry_paddr(outcome.entry, vaddr);
      answer.key     = outcome.entry.key;
      answer.pbmt    = outcome.entry.pbmt;
      answer.enclave = outcome.entry.owner;
    end else begin
      answer.fault = 1'b1;
      answer.cause = fault_cause(check, access);
      answer.gpa_valid = check == WALK_GUEST_FAULT;
      answer.implicit = implicit;
      answer.gpa = (implicit || (walk_fault && outcome.own_denied && !outcome.g_stage)) ?
          outcome.gpa : {outcome.gpa[GPA_W-1:OFFSET_W], vaddr[OFFSET_W-1:0]};
      if (walk_fault) begin
        answer.paddr      = {outcome.table_ppn, OFFSET_W'(0)};
        answer.log_valid  = (check == WALK_ACCESS_FAULT) && outcome.own_denied;
        answer.table_page = 1'b1;
        answer.g_stage    = outcome.g_stage;
      end else begin
        answer.paddr     = entry_paddr(outcome.entry, vaddr);
        answer.log_valid = check == WALK_ACCESS_FAULT;
      end
    end
    return answer;
  endfunction

  // Response select. The slot that may take a new result is the oldest of the port in an answer
  // cycle, or else the oldest that a walk result reaches, so that the choice waits for no
  // input. Another slot that finishes waits in SLOT_DONE.
  logic [PORTS-1:0][SLOTS-1:0] done_select;
  logic [PORTS-1:0][SLOTS-1:0] new_select;
  logic [PORTS-1:0][SLOTS-1:0] answer_select;
  logic [PORTS-1:0]            done_waiting;
  logic [PORTS-1:0]            new_lookup;
  logic [PORTS-1:0]            answer_from_done;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [SLOTS-1:0] done_here;
      logic [SLOTS-1:0] lookup_here;
      logic [SLOTS-1:0] walk_here_port;
      logic [SLOTS-1:0] new_here;
      for (int s = 0; s < SLOTS; s++) begin
        done_here[s]      = slot_done_i[s] && (port_i[s] == PORT_W'(p));
        lookup_here[s]    = lookup_group_i[s] && (port_i[s] == PORT_W'(p));
        walk_here_port[s] = walk_group_i[s] && (port_i[s] == PORT_W'(p));
      end
      done_here       = done_here & ~done_stale_i & ~behind_i;
      lookup_here     = lookup_here & ~behind_i;
      walk_here_port  = walk_here_port & ~behind_i;
      done_waiting[p] = |done_here;
      new_lookup[p]   = |lookup_here;
      if ((done_here & held_hit_i) != '0) begin
        done_here = done_here & held_hit_i;
      end
      new_here = new_lookup[p] ? lookup_here : walk_here_port;
      for (int s = 0; s < SLOTS; s++) begin
        done_select[p][s] = done_here[s] && !(|(done_here & older_column(SLOT_W'(s))));
        new_select[p][s]  = new_here[s] && !(|(new_here & older_column(SLOT_W'(s))));
      end
    end
  end

  // Epochs of every enclave that an answer can name, read before the answer is chosen, so
  // that the tag follows the choice by a select and not by a read of the copy
  logic [        1:0][EPOCH_W-1:0] lane_epoch;
  logic [EPOCH_W-1:0]              walk_epoch;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      lane_epoch[k] = epoch_copy_i[l2_lookup_resp_i[k].entry.owner];
    end
    walk_epoch = epoch_copy_i[l2_walk_result_i.entry.owner];
  end

  // Capture path of the chosen slot: the permission check runs on each lane's entry and on
  // the walk result directly, with the chosen slot's registered request, and the lanes are
  // selected afterwards
  logic       [PORTS-1:0]                new_valid;
  logic       [PORTS-1:0][ENCLAVE_W-1:0] new_enclave;
  logic       [PORTS-1:0][  EPOCH_W-1:0] new_epoch;
  answer_t    [PORTS-1:0]                new_answer;
  xlate_req_t [PORTS-1:0]                new_req;
  xlate_ctx_t [PORTS-1:0]                new_ctx;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic         [SLOTS-1:0] source;
      xlate_req_t               chosen_req;
      xlate_ctx_t               chosen_ctx;
      logic                     chosen_stale;
      logic                     chosen_walk_stale;
      logic                     chosen_walk;
      walk_status_e             walk_check;
      logic         [      1:0] lane_chosen;
      logic         [      1:0] lane_allowed;
      walk_result_t [      1:0] lane_result;
      answer_t      [      1:0] lane_answer;
      answer_t                  walk_answer;

      source            = '0;
      chosen_req        = '0;
      chosen_ctx        = '0;
      chosen_stale      = 1'b0;
      chosen_walk_stale = 1'b0;
      chosen_walk       = 1'b0;
      walk_check        = WALK_LEAF;
      for (int s = 0; s < SLOTS; s++) begin
        if (new_select[p][s]) begin
          source[source_i[s]] = 1'b1;
          chosen_req          = chosen_req | req_i[s];
          chosen_ctx          = chosen_ctx | ctx_i[s];
          chosen_stale        = chosen_stale | slot_stale_i[s];
          chosen_walk_stale   = chosen_walk_stale | walk_stale_i[s];
          chosen_walk         = chosen_walk | walk_group_i[s];
        end
      end

      new_req[p]     = chosen_req;
      new_ctx[p]     = chosen_ctx;
      new_valid[p]   = 1'b0;
      new_enclave[p] = chosen_ctx.enclave;
      new_epoch[p]   = epoch_copy_i[chosen_ctx.enclave];
      for (int k = 0; k < 2; k++) begin
        lane_chosen[k] = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          lane_chosen[k] = lane_chosen[k]
                        || (source[s] && (l2_lookup_resp_i[k].slot == L1_SLOT_W'(s)));
        end
        lane_chosen[k]  = lane_chosen[k] && l2_lookup_valid_i[k]
                       && (l2_lookup_resp_i[k].dtlb == IS_DTLB);
        lane_allowed[k] = entry_check(l2_lookup_resp_i[k].entry, chosen_req.access, chosen_req.hlvx,
                                      chosen_ctx) == WALK_LEAF;
      end

      // Every possible answer is coded while the lanes are matched, and one is selected last
      for (int k = 0; k < 2; k++) begin
        lane_result[k] = '0;
        lane_result[k].status = WALK_LEAF;
        lane_result[k].entry = l2_lookup_resp_i[k].entry;
        lane_answer[k] = answer_of(lane_result[k], chosen_req.vaddr, chosen_req.access,
                                   chosen_req.hlvx, chosen_ctx, 1'b0);
      end
      walk_answer = answer_of(l2_walk_result_i, chosen_req.vaddr, chosen_req.access,
                              chosen_req.hlvx, chosen_ctx, 1'b0);
      if (!new_lookup[p]) begin
        new_answer[p] = walk_answer;
      end else if (lane_chosen[1]) begin
        new_answer[p] = lane_answer[1];
      end else begin
        new_answer[p] = lane_answer[0];
      end

      if (new_lookup[p]) begin
        for (int k = 0; k < 2; k++) begin
          if (lane_chosen[k] && (l2_lookup_resp_i[k].status == L2_HIT) && lane_allowed[k]) begin
            new_valid[p] = !chosen_stale;
          end
          if (lane_chosen[k] && lane_allowed[k]) begin
            new_enclave[p] = l2_lookup_resp_i[k].entry.owner;
            new_epoch[p]   = lane_epoch[k];
          end
        end
      end else begin
        walk_check = result_check(l2_walk_result_i, chosen_req.access, chosen_req.hlvx, chosen_ctx);
        new_valid[p] = chosen_walk && !chosen_walk_stale;
        if (walk_check == WALK_LEAF) begin
          new_enclave[p] = l2_walk_result_i.entry.owner;
          new_epoch[p]   = walk_epoch;
        end
      end
    end
  end

  // Waiting answer of each port, coded from the stored result. A translation names the
  // entry's owner and a fault the requester, and both epochs are read ahead.
  answer_t    [PORTS-1:0]              done_answer;
  xlate_req_t [PORTS-1:0]              done_req;
  xlate_ctx_t [PORTS-1:0]              done_ctx;
  logic       [PORTS-1:0][EPOCH_W-1:0] done_epoch;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      walk_result_t chosen_result;
      logic         chosen_out_of_range;
      chosen_result       = '0;
      chosen_out_of_range = 1'b0;
      done_req[p]         = '0;
      done_ctx[p]         = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (done_select[p][s]) begin
          chosen_result       = chosen_result | done_result_i[s];
          chosen_out_of_range = chosen_out_of_range | out_of_range_i[s];
          done_req[p]         = done_req[p] | req_i[s];
          done_ctx[p]         = done_ctx[p] | ctx_i[s];
        end
      end
      done_answer[p] = answer_of(
        chosen_result,
        done_req[p].vaddr,
        done_req[p].access,
        done_req[p].hlvx,
        done_ctx[p],
        chosen_out_of_range
      );
      if (done_answer[p].fault) begin
        done_epoch[p] = epoch_copy_i[done_ctx[p].enclave];
      end else begin
        done_epoch[p] = epoch_copy_i[chosen_result.entry.owner];
      end
    end
  end

  always_comb begin
    answered_o = '0;
    for (int p = 0; p < PORTS; p++) begin
      answer_from_done[p] = done_waiting[p] && !(new_valid[p] && new_lookup[p]);
      answer_enclave_o[p] = answer_from_done[p] ? done_answer[p].enclave : new_enclave[p];
      answer_epoch_o[p]   = answer_from_done[p] ? done_epoch[p] : new_epoch[p];
      answer_select[p]    = answer_from_done[p] ? done_select[p] : new_select[p];
      answer_valid_o[p]   = done_waiting[p] || new_valid[p];
      if (answer_valid_o[p]) begin
        answered_o = answered_o | answer_select[p];
      end
    end
  end

  // Answer payload
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      answer_t                  chosen;
      logic    [CORE_TAG_W-1:0] chosen_tag;
      logic    [      VA_W-1:0] chosen_vaddr;
      access_e                  chosen_access;
      logic    [ ENCLAVE_W-1:0] chosen_requester;
      if (answer_from_done[p]) begin
        chosen           = done_answer[p];
        chosen_tag       = done_req[p].tag;
        chosen_vaddr     = done_req[p].vaddr;
        chosen_access    = done_req[p].access;
        chosen_requester = done_ctx[p].enclave;
      end else begin
        chosen           = new_answer[p];
        chosen_tag       = new_req[p].tag;
        chosen_vaddr     = new_req[p].vaddr;
        chosen_access    = new_req[p].access;
        chosen_requester = new_ctx[p].enclave;
      end

      answer_o[p]                   = '0;
      answer_o[p].tag               = chosen_tag;
      answer_o[p].fault             = chosen.fault;
      answer_o[p].paddr             = chosen.fault ? '0 : chosen.paddr;
      answer_o[p].key               = chosen.key;
      answer_o[p].pbmt              = chosen.pbmt;
      answer_o[p].epoch_tag.enclave = chosen.enclave;
      answer_o[p].cause             = chosen.cause;
      answer_o[p].tval              = chosen.fault ? chosen_vaddr : '0;
      answer_o[p].gpa_valid         = chosen.gpa_valid;
      answer_o[p].gpa               = chosen.gpa_valid ? chosen.gpa : '0;
      answer_o[p].implicit          = chosen.implicit;

      answer_log_valid_o[p]         = answer_valid_o[p] && chosen.log_valid;
      answer_log_o[p].requester     = chosen_requester;
      answer_log_o[p].owner         = chosen.owner;
      answer_log_o[p].owned         = chosen.owned;
      answer_log_o[p].state         = chosen.own_state;
      answer_log_o[p].access        = chosen_access;
      answer_log_o[p].table_page    = chosen.table_page;
      answer_log_o[p].g_stage       = chosen.g_stage;
      answer_log_o[p].vaddr         = chosen_vaddr;
      answer_log_o[p].gpa           = chosen.gpa;
      answer_log_o[p].paddr         = chosen.paddr;
    end
  end

endmodule
