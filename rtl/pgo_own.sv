// Ownership checker
//
// Every accepted check holds a slot until it is answered, and passes a two-stage pipeline:
// the first stage looks up the region descriptor, the second the word of page entries. A
// miss parks the slot on a table read (merged onto a read in flight to the same word), and
// the returning data wakes the slot, which runs the pipeline again carrying that data. An
// ownership register write flushes the cache and sends every check in flight back to the
// start. A bump takes effect with checks parked here: it flushes the cache, marks every
// check in its first pass with the bumped enclave and every table read in flight, and a
// marked check that ends on data the bump may have changed is discarded and sent again once,
// or dropped if the bump made its walk stale. Data that names no enclave can change without a
// bump, so a check takes it only from a read that started after the check did, and goes back
// once to read it again when it came from anywhere else.

module pgo_own
  import pgo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Checks from the walkers
    input  logic      ptw_own_req_valid_i,
    output logic      own_ptw_req_ready_o,
    input  own_req_t  ptw_own_req_i,
    output logic      own_ptw_resp_valid_o,
    output own_resp_t own_ptw_resp_o,

    // Table reads
    output logic       own_axi_read_valid_o,
    input  logic       axi_own_read_ready_i,
    output read_req_t  own_axi_read_o,
    input  logic       axi_own_resp_valid_i,
    input  read_resp_t axi_own_resp_i,

    input own_config_t regs_own_config_i,
    input logic        regs_own_flush_i,
    input logic        epoch_bump_valid_i,
    input bump_t       epoch_bump_i,

    // Bump wait: no check in its first pass steps while held; answers on their way and
    // checks sent again are reported
    input  logic epoch_hold_i,
    output logic own_epoch_busy_o,
    output logic own_epoch_resent_o
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned READS = OWN_READS;
  localparam int unsigned READ_W = $clog2(READS);
  localparam int unsigned WORD_ADDR_W = PA_W - 3;
  localparam int unsigned REGION_SHIFT = 21 - OFFSET_W;
  localparam int unsigned REGION_W = PPN_W - REGION_SHIFT;
  localparam int unsigned TABLE_ADDR_W = PA_W - OFFSET_W;
  localparam int unsigned ENTRY_W = $bits(own_page_entry_t);
  localparam int unsigned ENTRIES_PER_WORD = AXI_DATA_W / ENTRY_W;
  localparam int unsigned ENTRY_SELECT_W = $clog2(ENTRIES_PER_WORD);
  localparam int unsigned WORD_INDEX_W = REGION_SHIFT - ENTRY_SELECT_W;
  localparam int unsigned TABLE_PAD_W = WORD_ADDR_W - TABLE_ADDR_W - WORD_INDEX_W;
  localparam int unsigned LINE_W = $clog2(OWN_CACHE_ENTRIES);

  // Views of a table word: one per page entry, then the word as a descriptor
  localparam int unsigned VIEWS = ENTRIES_PER_WORD + 1;
  localparam int unsigned VIEW_DESC = ENTRIES_PER_WORD;
  localparam int unsigned VIEW_W = $clog2(VIEWS);

  // Descriptor fields
  localparam int unsigned DESC_KIND_LSB = 0;
  localparam int unsigned DESC_ENTRY_LSB = 16;
  localparam int unsigned DESC_TABLE_LSB = OFFSET_W;

  localparam own_page_entry_t ENTRY_HOST = '{
      owned: 1'b1,
      owner: '0,
      state: OWN_STATE_PRIVATE,
      reserved: 1'b0,
      key: '0
  };
  localparam own_page_entry_t ENTRY_FREE = '0;

  typedef enum logic [1:0] {
    CARRY_NONE  = 2'd0,
    CARRY_DESC  = 2'd1,
    CARRY_WORD  = 2'd2,
    CARRY_ERROR = 2'd3
  } carry_e;

  typedef enum logic [2:0] {
    SLOT_FREE      = 3'd0,
    SLOT_PIPE      = 3'd1,
    SLOT_WAIT_READ = 3'd2,
    SLOT_WAIT_FREE = 3'd3,
    SLOT_READY     = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    STEP_ANSWER    = 2'd0,
    STEP_DESC_MISS = 2'd1,
    STEP_WORD      = 2'd2
  } step_e;

  typedef enum logic [1:0] {
    PASS_FIRST     = 2'd0,
    PASS_DISCARDED = 2'd1,
    PASS_RESENT    = 2'd2
  } pass_e;

  logic stale;
  logic cache_flush;

  assign stale = regs_own_flush_i;
  assign cache_flush = epoch_bump_valid_i || regs_own_flush_i;

  // Reset release
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Check slots
  slot_state_e [      SLOTS-1:0]                  slot_state_q;
  logic        [      SLOTS-1:0][ READ_TAG_W-1:0] slot_tag_q;
  logic        [      SLOTS-1:0][      PPN_W-1:0] slot_ppn_q;
  logic        [      SLOTS-1:0][     READ_W-1:0] slot_read_q;
  logic        [      SLOTS-1:0]                  slot_word_level_q;
  carry_e      [      SLOTS-1:0]                  slot_carry_q;
  logic        [      SLOTS-1:0][ AXI_DATA_W-1:0] slot_data_q;
  logic        [      SLOTS-1:0][  ENCLAVE_W-1:0] slot_enclave_q;
  logic        [      SLOTS-1:0]                  slot_table_q;

  // Freshness: the read a slot waits on, or the descriptor it carries, was allocated after its
  // check was accepted, and so was the descriptor that gave its word's address. A fresh-only
  // slot takes no descriptor from the cache and merges only onto fresh reads.
  logic        [      SLOTS-1:0]                  slot_fresh_q;
  logic        [      SLOTS-1:0]                  slot_desc_fresh_q;
  logic        [      SLOTS-1:0]                  slot_fresh_only_q;
  logic        [      SLOTS-1:0]                  slot_back;

  // Marks: enclaves bumped during the first pass, and a bump that came between a descriptor
  // and its word
  pass_e       [      SLOTS-1:0]                  slot_pass_q;
  logic        [      SLOTS-1:0][   ENCLAVES-1:0] slot_mark_q;
  logic        [      SLOTS-1:0]                  slot_pointer_q;

  // Table reads
  logic        [      READS-1:0]                  read_valid_q;
  logic        [      READS-1:0]                  read_stale_q;
  logic        [      READS-1:0]                  read_marked_q;
  logic        [      READS-1:0][WORD_ADDR_W-1:0] read_addr_q;
  logic        [      READS-1:0][      SLOTS-1:0] read_fresh_q;
  logic        [      READS-1:0]                  read_fill_q;
  logic        [      READS-1:0]                  read_refill_q;
  logic        [      READS-1:0][     LINE_W-1:0] read_line_q;

  // Cache
  logic        [            1:0][WORD_ADDR_W-1:0] cache_lookup_addr;
  logic        [            1:0][      VIEWS-1:0] cache_lookup_view;
  logic        [            1:0]                  cache_hit;
  logic        [            1:0][ AXI_DATA_W-1:0] cache_data;
  logic        [            1:0]                  cache_present;
  logic        [            1:0][     LINE_W-1:0] cache_line;
  logic                                           fill_valid;
  logic        [WORD_ADDR_W-1:0]                  fill_addr;

  // Read response
  logic                                           resp_take;
  logic        [     READ_W-1:0]                  resp_read;
  logic                                           resp_current;
  logic        [      VIEWS-1:0]                  resp_names;

  // Views of the returning word that name an enclave
  always_comb begin
    for (int unsigned lane = 0; lane < ENTRIES_PER_WORD; lane++) begin
      resp_names[lane] = axi_own_resp_i.data[lane*ENTRY_W+ENTRY_W-1];
    end
    resp_names[VIEW_DESC] =
        (axi_own_resp_i.data[DESC_KIND_LSB+:2] == REGION_TABLE)
        || ((axi_own_resp_i.data[DESC_KIND_LSB+:2] == REGION_UNIFORM)
            && axi_own_resp_i.data[DESC_ENTRY_LSB+ENTRY_W-1]);
  end

  // A marked read feeds the slots waiting on it but fills nothing. Data returning in a bump's
  // broadcast cycle counts as marked, since the flush of that cycle would not cover it. A word
  // with no view that names an enclave is of no use to any later check.
  assign resp_take = axi_own_resp_valid_i;
  assign resp_read = axi_own_resp_i.tag[READ_W-1:0];
  assign resp_current = resp_take && !read_stale_q[resp_read] && !stale;
  assign fill_valid   = resp_current && !read_marked_q[resp_read] && !epoch_bump_valid_i
                        && !axi_own_resp_i.error && read_fill_q[resp_read] && (resp_names != '0);
  assign fill_addr = read_addr_q[resp_read];

  pgo_own_cache #(
      .ENTRIES(OWN_CACHE_ENTRIES),
      .PORTS  (2),
      .VIEWS  (VIEWS)
  ) u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_addr_i   (cache_lookup_addr),
      .lookup_view_i   (cache_lookup_view),
      .lookup_hit_o    (cache_hit),
      .lookup_data_o   (cache_data),
      .lookup_present_o(cache_present),
      .lookup_index_o  (cache_line),
      .fill_valid_i    (fill_valid),
      .fill_addr_i     (fill_addr),
      .fill_data_i     (axi_own_resp_i.data),
      .fill_names_i    (resp_names),
      .fill_refill_i   (read_refill_q[resp_read]),
      .fill_index_i    (read_line_q[resp_read]),
      .flush_i         (cache_flush)
  );

  // Pipeline launch: replays first, then new checks. Under the hold only checks sent again
  // replay, so that no other check ends while a bump waits.
  logic              ready_any;
  logic [SLOT_W-1:0] ready_slot;
  logic              free_any;
  logic [SLOT_W-1:0] free_slot;
  logic              launch_replay;
  logic              launch_new;
  logic              launch_resend;

  always_comb begin
    ready_any  = 1'b0;
    ready_slot = '0;
    free_any   = 1'b0;
    free_slot  = '0;
    for (int unsigned i = SLOTS; i > 0; i--) begin
      if ((slot_state_q[i-1] == SLOT_READY)
          && (!epoch_hold_i || (slot_pass_q[i-1] == PASS_RESENT))) begin
        ready_any  = 1'b1;
        ready_slot = SLOT_W'(i - 1);
      end
      if (slot_state_q[i-1] == SLOT_FREE) begin
        free_any  = 1'b1;
        free_slot = SLOT_W'(i - 1);
      end
    end
  end

  assign own_ptw_req_ready_o = active_q && free_any && !ready_any && !epoch_hold_i;
  assign launch_replay       = ready_any;
  assign launch_new          = ptw_own_req_valid_i && own_ptw_req_ready_o;
  assign launch_resend       = launch_replay && (slot_pass_q[ready_slot] == PASS_DISCARDED);

  // Stage 1: descriptor
  logic                    p1_valid_q;
  logic   [    SLOT_W-1:0] p1_slot_q;
  logic   [     PPN_W-1:0] p1_ppn_q;
  carry_e                  p1_carry_q;
  logic   [AXI_DATA_W-1:0] p1_data_q;
  logic                    p1_fresh_q;
  logic                    p1_fresh_only_q;
  logic                    p1_redo_q;

  // A launch in a stale cycle may carry data read before the register write, so it is redone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_redo_q  <= 1'b0;
    end else begin
      p1_valid_q <= launch_replay || launch_new;
      p1_redo_q  <= stale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_replay) begin
      p1_slot_q       <= ready_slot;
      p1_ppn_q        <= slot_ppn_q[ready_slot];
      p1_carry_q      <= slot_carry_q[ready_slot];
      p1_data_q       <= slot_data_q[ready_slot];
      p1_fresh_q      <= slot_fresh_q[ready_slot];
      p1_fresh_only_q <= slot_fresh_only_q[ready_slot];
    end else if (launch_new) begin
      p1_slot_q       <= free_slot;
      p1_ppn_q        <= ptw_own_req_i.ppn;
      p1_carry_q      <= CARRY_NONE;
      p1_fresh_q      <= 1'b0;
      p1_fresh_only_q <= 1'b0;
    end
  end

  logic            [      REGION_W-1:0] p1_region;
  logic            [   WORD_ADDR_W-1:0] p1_desc_addr;
  logic                                 p1_desc_hit;
  logic            [    AXI_DATA_W-1:0] p1_desc;
  region_kind_e                         p1_desc_kind;
  step_e                                p1_step;
  own_page_entry_t                      p1_entry;
  own_granule_e                         p1_granule;
  logic                                 p1_error;
  logic                                 p1_uniform;
  logic            [   WORD_ADDR_W-1:0] p1_addr;
  logic            [ENTRY_SELECT_W-1:0] p1_entry_select;

  assign p1_region = p1_ppn_q[PPN_W-1:REGION_SHIFT];
  assign p1_entry_select = p1_ppn_q[ENTRY_SELECT_W-1:0];
  assign p1_desc_addr = regs_own_config_i.base[PA_W-1:3] + WORD_ADDR_W'(p1_region);
  assign cache_lookup_addr[0] = p1_desc_addr;
  assign cache_lookup_view[0] = p1_fresh_only_q ? '0 : VIEWS'(1) << VIEW_DESC;

  // The data select follows the address compare alone, so a word that is being refilled into
  // its own line is not forwarded, and a lookup of it in that cycle misses.
  assign p1_desc_hit = cache_hit[0]
                       || (!cache_present[0] && fill_valid && (fill_addr == p1_desc_addr)
                           && ((resp_names & cache_lookup_view[0]) != '0));
  assign p1_desc           = (p1_carry_q == CARRY_DESC) ? p1_data_q :
                             cache_present[0] ? cache_data[0] : axi_own_resp_i.data;
  assign p1_desc_kind = region_kind_e'(p1_desc[DESC_KIND_LSB+:2]);

  always_comb begin
    p1_step    = STEP_ANSWER;
    p1_entry   = ENTRY_FREE;
    p1_granule = GRANULE_2M;
    p1_error   = 1'b0;
    p1_uniform = 1'b0;
    p1_addr    = p1_desc_addr;
    if (!regs_own_config_i.enable) begin
      p1_entry   = ENTRY_HOST;
      p1_granule = GRANULE_ANY;
    end else if (p1_carry_q == CARRY_ERROR) begin
      p1_granule = GRANULE_4K;
      p1_error   = 1'b1;
    end else if (p1_carry_q == CARRY_WORD) begin
      p1_entry   = own_page_entry_t'(p1_data_q[p1_entry_select*ENTRY_W+:ENTRY_W]);
      p1_granule = GRANULE_4K;
    end else if ((p1_carry_q == CARRY_NONE) && (PA_W'(p1_region) >= regs_own_config_i.limit)) begin
      p1_entry = ENTRY_FREE;
    end else if ((p1_carry_q == CARRY_NONE) && !p1_desc_hit) begin
      p1_step = STEP_DESC_MISS;
    end else begin
      // Every kind is listed, and an idle stage holds an unknown descriptor, so no unique
      case (p1_desc_kind)
        REGION_INVALID: p1_entry = ENTRY_FREE;
        REGION_UNIFORM: begin
          p1_entry   = own_page_entry_t'(p1_desc[DESC_ENTRY_LSB+:ENTRY_W]);
          p1_uniform = 1'b1;
        end
        REGION_TABLE: begin
          p1_step = STEP_WORD;
          p1_addr = {
            p1_desc[DESC_TABLE_LSB+:TABLE_ADDR_W],
            TABLE_PAD_W'(0),
            p1_ppn_q[ENTRY_SELECT_W+:WORD_INDEX_W]
          };
        end
        REGION_RSVD: begin
          p1_granule = GRANULE_4K;
          p1_error   = 1'b1;
        end
      endcase
    end
  end

  // Stage 2: page-entry word and misses
  logic                                 p2_valid_q;
  logic            [        SLOT_W-1:0] p2_slot_q;
  logic                                 p2_redo_q;
  step_e                                p2_step_q;
  own_page_entry_t                      p2_entry_q;
  own_granule_e                         p2_granule_q;
  logic                                 p2_error_q;
  logic                                 p2_uniform_q;
  logic                                 p2_carried_word_q;
  logic                                 p2_desc_fresh_q;
  logic                                 p2_fresh_only_q;
  logic            [   WORD_ADDR_W-1:0] p2_addr_q;
  logic            [ENTRY_SELECT_W-1:0] p2_entry_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_redo_q  <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p2_redo_q  <= p1_redo_q || stale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_slot_q         <= p1_slot_q;
      p2_step_q         <= p1_step;
      p2_entry_q        <= p1_entry;
      p2_granule_q      <= p1_granule;
      p2_error_q        <= p1_error;
      p2_uniform_q      <= p1_uniform;
      p2_carried_word_q <= (p1_carry_q == CARRY_WORD);
      p2_desc_fresh_q   <= (p1_carry_q == CARRY_DESC) && p1_fresh_q;
      p2_fresh_only_q   <= p1_fresh_only_q;
      p2_addr_q         <= p1_addr;
      p2_entry_select_q <= p1_entry_select;
    end
  end

  logic                  p2_hit;
  logic [AXI_DATA_W-1:0] p2_word;
  logic                  p2_live;
  logic                  p2_answer;
  logic                  p2_desc_found;
  logic                  p2_miss;
  logic                  merge_any;
  logic [    READ_W-1:0] merge_read;
  logic                  twin_any;
  logic                  read_free_any;
  logic [    READ_W-1:0] read_free;
  logic                  p2_allocate;

  // A fresh-only slot looks its descriptor up with no view, so that it always misses
  always_comb begin
    cache_lookup_view[1] = VIEWS'(1) << p2_entry_select_q;
    if (p2_step_q == STEP_DESC_MISS) begin
      cache_lookup_view[1] = p2_fresh_only_q ? '0 : VIEWS'(1) << VIEW_DESC;
    end
  end

  assign cache_lookup_addr[1] = p2_addr_q;
  assign p2_hit = cache_hit[1]
                  || (!cache_present[1] && fill_valid && (fill_addr == p2_addr_q)
                      && ((resp_names & cache_lookup_view[1]) != '0));
  assign p2_word = cache_present[1] ? cache_data[1] : axi_own_resp_i.data;
  assign p2_live = p2_valid_q && !p2_redo_q && !stale;

  assign p2_answer     = p2_live && ((p2_step_q == STEP_ANSWER) || ((p2_step_q == STEP_WORD) && p2_hit));
  assign p2_desc_found = p2_live && (p2_step_q == STEP_DESC_MISS) && p2_hit;
  assign p2_miss = p2_live && (p2_step_q != STEP_ANSWER) && !p2_hit;

  // Outcome of a check in its first pass. Its mark is indexed by the requester and by the
  // owner of the entry found, and the pointer bit counts for an entry from a word. A hit on
  // an enclave requester drops the check, whose walk the same bump made stale; any other hit
  // discards it, to be sent again from the start.
  own_page_entry_t                 p2_found;
  logic                            p2_from_word;
  logic            [ ENCLAVES-1:0] p2_mark;
  logic            [ENCLAVE_W-1:0] p2_requester;
  logic                            p2_first;
  logic                            p2_requester_hit;
  logic                            p2_entry_hit;
  logic                            p2_pointer_hit;
  logic                            p2_drop;
  logic                            p2_discard;
  logic                            p2_respond;

  assign p2_found = (p2_step_q == STEP_WORD)
                    ? own_page_entry_t'(p2_word[p2_entry_select_q*ENTRY_W+:ENTRY_W]) : p2_entry_q;
  assign p2_from_word = (p2_step_q == STEP_WORD) || p2_carried_word_q;
  assign p2_mark = slot_mark_q[p2_slot_q];
  assign p2_requester = slot_enclave_q[p2_slot_q];
  assign p2_first = slot_pass_q[p2_slot_q] == PASS_FIRST;
  assign p2_requester_hit = p2_mark[p2_requester];
  assign p2_entry_hit = (p2_from_word || p2_uniform_q) && p2_found.owned && p2_mark[p2_found.owner];
  assign p2_pointer_hit = slot_pointer_q[p2_slot_q] && p2_from_word;
  assign p2_drop = p2_answer && p2_first && p2_requester_hit && (p2_requester != '0);
  assign p2_discard = p2_answer && p2_first && !p2_drop
                      && (p2_requester_hit || p2_entry_hit || p2_pointer_hit);
  assign p2_respond = p2_answer && !p2_discard;

  // Nothing merges onto a stale or marked read, nor onto one whose data is returning now. A
  // fresh-only slot passes over a read that is not fresh for it, and its own read then fills
  // nothing, so that the word is not cached twice.
  always_comb begin
    merge_any     = 1'b0;
    merge_read    = '0;
    twin_any      = 1'b0;
    read_free_any = 1'b0;
    read_free     = '0;
    for (int unsigned r = READS; r > 0; r--) begin
      if (read_valid_q[r-1] && !read_stale_q[r-1] && !read_marked_q[r-1]
          && (read_addr_q[r-1] == p2_addr_q)
          && !(resp_take && (resp_read == READ_W'(r - 1)))) begin
        twin_any = 1'b1;
        if (!p2_fresh_only_q || read_fresh_q[r-1][p2_slot_q]) begin
          merge_any  = 1'b1;
          merge_read = READ_W'(r - 1);
        end
      end
      if (!read_valid_q[r-1]) begin
        read_free_any = 1'b1;
        read_free     = READ_W'(r - 1);
      end
    end
  end

  assign p2_allocate = p2_miss && !merge_any && read_free_any;

  // Response
  logic      resp_valid_q;
  own_resp_t resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= p2_respond;
    end
  end

  // A dropped check answers with an error, which its stale walk does not use
  always_ff @(posedge clk_i) begin
    if (p2_respond) begin
      resp_q.tag <= slot_tag_q[p2_slot_q];
      if (p2_drop) begin
        resp_q.entry   <= ENTRY_FREE;
        resp_q.granule <= GRANULE_4K;
        resp_q.error   <= 1'b1;
      end else if (p2_step_q == STEP_WORD) begin
        resp_q.entry   <= p2_found;
        resp_q.granule <= GRANULE_4K;
        resp_q.error   <= 1'b0;
      end else begin
        resp_q.entry   <= p2_entry_q;
        resp_q.granule <= p2_granule_q;
        resp_q.error   <= p2_error_q;
      end
    end
  end

  assign own_ptw_resp_valid_o = resp_valid_q;
  assign own_ptw_resp_o       = resp_q;

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {SLOTS{SLOT_FREE}};
    end else begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (launch_replay && (ready_slot == SLOT_W'(i))) begin
          slot_state_q[i] <= SLOT_PIPE;
        end else if (launch_new && (free_slot == SLOT_W'(i))) begin
          slot_state_q[i] <= SLOT_PIPE;
        end else if (p2_valid_q && (p2_slot_q == SLOT_W'(i))) begin
          if (p2_respond) begin
            slot_state_q[i] <= SLOT_FREE;
          end else if (p2_discard || p2_desc_found || !p2_live) begin
            slot_state_q[i] <= SLOT_READY;
          end else if (merge_any || p2_allocate) begin
            slot_state_q[i] <= SLOT_WAIT_READ;
          end else if (resp_take) begin
            slot_state_q[i] <= SLOT_READY;
          end else begin
            slot_state_q[i] <= SLOT_WAIT_FREE;
          end
        end else if (stale && (slot_state_q[i] != SLOT_FREE) && (slot_state_q[i] != SLOT_PIPE)) begin
          slot_state_q[i] <= SLOT_READY;
        end else if ((slot_state_q[i] == SLOT_WAIT_READ) && resp_take
                     && (slot_read_q[i] == resp_read)) begin
          slot_state_q[i] <= SLOT_READY;
        end else if ((slot_state_q[i] == SLOT_WAIT_FREE) && resp_take) begin
          slot_state_q[i] <= SLOT_READY;
        end
      end
    end
  end

  // Going back for data that names no enclave, read before the check started: a descriptor from
  // a read that is not fresh for the slot, or a free entry whose word or descriptor was not
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      slot_back[i] = (slot_state_q[i] == SLOT_WAIT_READ) && resp_current
                     && (slot_read_q[i] == resp_read) && !axi_own_resp_i.error;
      if (slot_word_level_q[i]) begin
        slot_back[i] = slot_back[i] && !resp_names[VIEW_W'(slot_ppn_q[i][ENTRY_SELECT_W-1:0])]
                       && !(slot_fresh_q[i] && slot_desc_fresh_q[i]);
      end else begin
        slot_back[i] = slot_back[i] && !resp_names[VIEW_DESC] && !slot_fresh_q[i];
      end
    end
  end

  // Slot contents; a slot that is sent back to the start carries nothing
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (launch_new && (free_slot == SLOT_W'(i))) begin
        slot_tag_q[i]     <= ptw_own_req_i.tag;
        slot_ppn_q[i]     <= ptw_own_req_i.ppn;
        slot_enclave_q[i] <= ptw_own_req_i.enclave;
        slot_table_q[i]   <= ptw_own_req_i.kind != CHECK_DATA;
      end

      if (p2_valid_q && (p2_slot_q == SLOT_W'(i))) begin
        slot_carry_q[i]      <= p2_desc_found ? CARRY_DESC : CARRY_NONE;
        slot_data_q[i]       <= p2_word;
        slot_read_q[i]       <= merge_any ? merge_read : read_free;
        slot_word_level_q[i] <= (p2_step_q == STEP_WORD);
        slot_fresh_q[i]      <= !p2_desc_found && (!merge_any || read_fresh_q[merge_read][i]);
        slot_desc_fresh_q[i] <= p2_desc_fresh_q;
      end else if (stale && (slot_state_q[i] != SLOT_PIPE)) begin
        slot_carry_q[i] <= CARRY_NONE;
      end else if ((slot_state_q[i] == SLOT_WAIT_READ) && resp_take
                   && (slot_read_q[i] == resp_read)) begin
        slot_carry_q[i] <= !resp_current || slot_back[i] ? CARRY_NONE :
                           axi_own_resp_i.error ? CARRY_ERROR :
                           slot_word_level_q[i] ? CARRY_WORD : CARRY_DESC;
        slot_data_q[i] <= axi_own_resp_i.data;
      end
    end
  end

  // Passes and marks. The broadcast finds the pipeline empty, because the hold stops every
  // launch but a resend two cycles ahead of it and the epoch unit waits for checks sent again.
  // It marks each slot in its first pass, except a table-page check for a host bump, and sets
  // the pointer bit of a slot that waits on a read or carries a descriptor, whose word may then
  // come from after the bump. A slot waiting for a read slot carries nothing and looks its
  // descriptor up again.
  logic [SLOTS-1:0] bump_marks;

  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      bump_marks[i] = epoch_bump_valid_i && (slot_state_q[i] != SLOT_FREE)
                      && (slot_pass_q[i] == PASS_FIRST)
                      && !(slot_table_q[i] && (epoch_bump_i.enclave == '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pass_q       <= {SLOTS{PASS_FIRST}};
      slot_mark_q       <= '0;
      slot_pointer_q    <= '0;
      slot_fresh_only_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        // A discarded check, and one that went back, reads every descriptor anew
        if (launch_new && (free_slot == SLOT_W'(i))) begin
          slot_fresh_only_q[i] <= 1'b0;
        end else if ((p2_valid_q && (p2_slot_q == SLOT_W'(i)) && p2_discard) || slot_back[i]) begin
          slot_fresh_only_q[i] <= 1'b1;
        end

        if (launch_new && (free_slot == SLOT_W'(i))) begin
          slot_pass_q[i]    <= PASS_FIRST;
          slot_mark_q[i]    <= '0;
          slot_pointer_q[i] <= 1'b0;
        end else if (launch_resend && (ready_slot == SLOT_W'(i))) begin
          slot_pass_q[i] <= PASS_RESENT;
        end else if (p2_valid_q && (p2_slot_q == SLOT_W'(i)) && p2_discard) begin
          slot_pass_q[i]    <= PASS_DISCARDED;
          slot_mark_q[i]    <= '0;
          slot_pointer_q[i] <= 1'b0;
        end else if (bump_marks[i]) begin
          slot_mark_q[i][epoch_bump_i.enclave] <= 1'b1;
          if ((slot_state_q[i] == SLOT_WAIT_READ)
              || ((slot_state_q[i] == SLOT_READY) && (slot_carry_q[i] == CARRY_DESC))) begin
            slot_pointer_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Read slots and the issue queue, which cannot overflow with one entry per read slot
  logic [ READS-1:0][READ_W-1:0] issue_queue_q;
  logic [READ_W-1:0]             issue_head_q;
  logic [READ_W-1:0]             issue_tail_q;
  logic [  READ_W:0]             issue_count_q;
  logic                          issue_take;

  assign own_axi_read_valid_o = (issue_count_q != '0);
  assign issue_take           = own_axi_read_valid_o && axi_own_read_ready_i;

  assign own_axi_read_o.tag   = READ_TAG_W'(issue_queue_q[issue_head_q]);
  assign own_axi_read_o.addr  = {read_addr_q[issue_queue_q[issue_head_q]], 3'b000};
  assign own_axi_read_o.key   = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= '0;
      read_stale_q  <= '0;
      read_marked_q <= '0;
      issue_head_q  <= '0;
      issue_tail_q  <= '0;
      issue_count_q <= '0;
    end else begin
      for (int unsigned r = 0; r < READS; r++) begin
        if (p2_allocate && (read_free == READ_W'(r))) begin
          read_valid_q[r]  <= 1'b1;
          read_stale_q[r]  <= 1'b0;
          read_marked_q[r] <= 1'b0;
        end else if (resp_take && (resp_read == READ_W'(r))) begin
          read_valid_q[r]  <= 1'b0;
          read_stale_q[r]  <= 1'b0;
          read_marked_q[r] <= 1'b0;
        end else begin
          if (stale) begin
            read_stale_q[r] <= read_valid_q[r];
          end
          if (epoch_bump_valid_i && read_valid_q[r]) begin
            read_marked_q[r] <= 1'b1;
          end
        end
      end

      if (p2_allocate) begin
        issue_tail_q <= issue_tail_q + 1'b1;
      end
      if (issue_take) begin
        issue_head_q <= issue_head_q + 1'b1;
      end
      issue_count_q <= issue_count_q + (READ_W + 1)'(p2_allocate) - (READ_W + 1)'(issue_take);
    end
  end

  // A read of a word that the cache holds refills that line. One allocated while the word is
  // filled, or while another read of it is in flight, fills nothing.
  always_ff @(posedge clk_i) begin
    if (p2_allocate) begin
      read_addr_q[read_free]      <= p2_addr_q;
      read_fill_q[read_free]      <= !twin_any && !(fill_valid && (fill_addr == p2_addr_q));
      read_refill_q[read_free]    <= cache_present[1];
      read_line_q[read_free]      <= cache_line[1];
      issue_queue_q[issue_tail_q] <= read_free;
    end

    for (int unsigned r = 0; r < READS; r++) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (p2_allocate && (read_free == READ_W'(r))) begin
          read_fresh_q[r][i] <= 1'b1;
        end else if (launch_new && (free_slot == SLOT_W'(i))) begin
          read_fresh_q[r][i] <= 1'b0;
        end
      end
    end
  end

  // Bump wait
  // Busy while a check is in the pipeline or its answer waits in the register. Checks parked
  // on memory are not waited for, except those sent again.
  logic resent_any;

  always_comb begin
    resent_any = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      resent_any = resent_any || ((slot_state_q[i] != SLOT_FREE)
                                  && (slot_pass_q[i] == PASS_RESENT));
    end
  end

  assign own_epoch_busy_o   = p1_valid_q || p2_valid_q || resp_valid_q;
  assign own_epoch_resent_o = resent_any;

  logic unused_request;
  assign unused_request = ^{axi_own_resp_i.tag[READ_TAG_W-1:READ_W],
                            regs_own_config_i.base[2:0],
                            p1_desc[AXI_DATA_W-1:PA_W], p1_desc[DESC_TABLE_LSB-1:2],
                            cache_line[0]};

endmodule
