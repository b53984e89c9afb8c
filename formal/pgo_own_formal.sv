// Proof harness for the ownership checker: stale data, marked checks and reads in flight
//
// One enclave, a free constant, is watched. The memory model writes a marker into the key of
// every owned entry that it returns: the number of register writes and of bumps of the watched
// enclave seen before the read was issued. A page-entry read copies the key marker from the
// descriptor that gave its address, since the table pointer covers the key bits, and puts the
// bump count at its own issue into the state and reserved bits. An answer taken from data read
// before the latest register write, or from an entry of the watched enclave, or for it, read
// before its latest bump, carries an old marker, and so does a word read after a bump that
// came after its descriptor.
//
// Entries may also be free. Every read is numbered at its address handshake, a table
// descriptor passes its number on in unused bits of its array's address, a free entry in a word
// returns its own read's number as owner and its descriptor's as key, and a free uniform entry
// its descriptor's number as owner. So a free answer shows whether its reads followed the
// check's start. Invalid and reserved descriptors are left out, because the design decides
// whether to read them again exactly as for a uniform descriptor with a free entry (a
// reserved one then answers with an error, which the freshness check leaves out). A word's
// address carries its descriptor's number, so a check whose descriptor was read after its
// start never meets an older read or cached copy of its word.

module pgo_own_formal
  import pgo_pkg::*;
(
    input logic clk_i,

    // Free inputs from the walkers, the memory and the registers
    input logic                         ptw_own_req_valid_i,
    input own_req_t                     ptw_own_req_i,
    input logic                         axi_own_read_ready_i,
    input logic                         axi_own_resp_valid_i,
    input logic        [READ_TAG_W-1:0] axi_own_resp_tag_i,
    input logic        [AXI_DATA_W-1:0] axi_own_resp_data_i,
    input logic                         axi_own_resp_error_i,
    input own_config_t                  regs_own_config_i,
    input logic                         regs_own_flush_i,
    input logic                         epoch_bump_valid_i,
    input logic        [ ENCLAVE_W-1:0] epoch_bump_enclave_i,
    input logic        [ ENCLAVE_W-1:0] watched_i,
    input logic                         epoch_hold_i
);

  localparam int unsigned TAGS = 1 << READ_TAG_W;
  localparam int unsigned ENTRY_W = $bits(own_page_entry_t);
  localparam int unsigned LANES = AXI_DATA_W / ENTRY_W;
  localparam int unsigned MARK_LSB = 16;
  localparam int unsigned TABLE_FLAG = PA_W - 1;
  localparam int unsigned OWNED_BIT = ENTRY_W - 1;
  localparam int unsigned COUNT_W = KEY_W / 2;
  localparam int unsigned WORD_MARK_LSB = KEY_W;
  localparam int unsigned OWNER_LSB = ENTRY_W - 1 - ENCLAVE_W;
  localparam int unsigned NUMBER_W = KEY_W;
  localparam int unsigned NUMBER_LSB = 32;
  localparam int unsigned REGION_SHIFT = 21 - OFFSET_W;

  // Reset in the first cycle only
  logic rst_ni;
  // The proof starts from this value, so reset is held in the first cycle only.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET
  logic started_q = 1'b0;
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Design
  logic       own_ptw_req_ready_o;
  logic       own_ptw_resp_valid_o;
  own_resp_t  own_ptw_resp_o;
  logic       own_epoch_busy_o;
  logic       own_epoch_resent_o;
  logic       own_axi_read_valid_o;
  read_req_t  own_axi_read_o;
  read_resp_t axi_own_resp;

  bump_t      bump;

  assign bump.enclave = epoch_bump_enclave_i;

  pgo_own u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ptw_own_req_valid_i (ptw_own_req_valid_i),
      .own_ptw_req_ready_o (own_ptw_req_ready_o),
      .ptw_own_req_i       (ptw_own_req_i),
      .own_ptw_resp_valid_o(own_ptw_resp_valid_o),
      .own_ptw_resp_o      (own_ptw_resp_o),
      .own_axi_read_valid_o(own_axi_read_valid_o),
      .axi_own_read_ready_i(axi_own_read_ready_i),
      .own_axi_read_o      (own_axi_read_o),
      .axi_own_resp_valid_i(axi_own_resp_valid_i),
      .axi_own_resp_i      (axi_own_resp),
      .regs_own_config_i   (regs_own_config_i),
      .regs_own_flush_i    (regs_own_flush_i),
      .epoch_bump_valid_i  (epoch_bump_valid_i),
      .epoch_bump_i        (bump),
      .epoch_hold_i        (epoch_hold_i),
      .own_epoch_busy_o    (own_epoch_busy_o),
      .own_epoch_resent_o  (own_epoch_resent_o)
  );

  // Register writes and bumps of the watched enclave, the marker of the current data
  logic               watched_bump;
  logic [COUNT_W-1:0] register_count_q;
  logic [COUNT_W-1:0] watched_count_q;
  logic [  KEY_W-1:0] generation;

  assign watched_bump = epoch_bump_valid_i && (epoch_bump_enclave_i == watched_i);
  assign generation   = {watched_count_q, register_count_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      register_count_q <= '0;
      watched_count_q  <= '0;
    end else begin
      if (regs_own_flush_i) begin
        register_count_q <= register_count_q + 1'b1;
      end
      if (watched_bump) begin
        watched_count_q <= watched_count_q + 1'b1;
      end
    end
  end

  // Checks and reads open at the ports
  logic                                         req_fire;
  logic                                         read_fire;
  logic [              TAGS-1:0]                check_open_q;
  logic [              TAGS-1:0][ENCLAVE_W-1:0] check_enclave_q;
  logic [              TAGS-1:0]                check_table_q;
  logic [              TAGS-1:0]                read_open_q;
  logic [              TAGS-1:0][     PA_W-1:0] read_addr_q;
  logic [              TAGS-1:0][    KEY_W-1:0] read_mark_q;
  logic [              TAGS-1:0][ NUMBER_W-1:0] read_number_q;
  logic [          NUMBER_W-1:0]                issue_count_q;

  // Each check's start in read numbers, and whether its page lies beyond the limit
  logic [              TAGS-1:0][ NUMBER_W-1:0] check_start_q;
  logic [              TAGS-1:0]                check_beyond_q;
  logic [PPN_W-REGION_SHIFT-1:0]                request_region;

  assign request_region = ptw_own_req_i.ppn[PPN_W-1:REGION_SHIFT];

  assign req_fire = ptw_own_req_valid_i && own_ptw_req_ready_o;
  assign read_fire = own_axi_read_valid_o && axi_own_read_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_open_q <= '0;
      read_open_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (req_fire && (ptw_own_req_i.tag == READ_TAG_W'(t))) begin
          check_open_q[t]    <= 1'b1;
          check_enclave_q[t] <= ptw_own_req_i.enclave;
          check_table_q[t]   <= ptw_own_req_i.kind != CHECK_DATA;
        end else if (own_ptw_resp_valid_o && (own_ptw_resp_o.tag == READ_TAG_W'(t))) begin
          check_open_q[t] <= 1'b0;
        end
        if (read_fire && (own_axi_read_o.tag == READ_TAG_W'(t))) begin
          read_open_q[t]   <= 1'b1;
          read_addr_q[t]   <= own_axi_read_o.addr;
          read_mark_q[t]   <= generation;
          read_number_q[t] <= issue_count_q;
        end else if (axi_own_resp_valid_i && (axi_own_resp_tag_i == READ_TAG_W'(t))) begin
          read_open_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
    end else if (read_fire) begin
      issue_count_q <= issue_count_q + 1'b1;
    end
  end

  // A read number before another, in the few reads that the depth allows
  function automatic logic number_before(logic [NUMBER_W-1:0] number, logic [NUMBER_W-1:0] start);
    logic [NUMBER_W-1:0] distance;
    distance = number - start;
    return distance[NUMBER_W-1];
  endfunction

  // Memory data: every owned key holds a marker, every free entry its read numbers, and a table
  // descriptor's array address its own read number
  logic [      PA_W-1:0] resp_addr;
  logic [     KEY_W-1:0] resp_mark;
  logic [AXI_DATA_W-1:0] resp_data;
  logic [  NUMBER_W-1:0] resp_number;

  assign resp_addr   = read_addr_q[axi_own_resp_tag_i];
  assign resp_number = read_number_q[axi_own_resp_tag_i];

  always_comb begin
    resp_data = axi_own_resp_data_i;
    if (resp_addr[TABLE_FLAG]) begin
      resp_mark = resp_addr[MARK_LSB+:KEY_W];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (axi_own_resp_data_i[lane*ENTRY_W+OWNED_BIT]) begin
          resp_data[lane*ENTRY_W+:KEY_W] = resp_mark;
          resp_data[lane*ENTRY_W+WORD_MARK_LSB+:COUNT_W] =
              read_mark_q[axi_own_resp_tag_i][KEY_W-1-:COUNT_W];
        end else begin
          resp_data[lane*ENTRY_W+OWNER_LSB+:ENCLAVE_W] = resp_number;
          resp_data[lane*ENTRY_W+:KEY_W] = resp_addr[NUMBER_LSB+:NUMBER_W];
        end
      end
    end else begin
      resp_mark = read_mark_q[axi_own_resp_tag_i];
      resp_data[MARK_LSB+:KEY_W] = resp_mark;
      resp_data[TABLE_FLAG] = 1'b1;
      resp_data[NUMBER_LSB+:NUMBER_W] = resp_number;
      if (!axi_own_resp_data_i[MARK_LSB+OWNED_BIT]) begin
        resp_data[MARK_LSB+OWNER_LSB+:ENCLAVE_W] = resp_number;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (req_fire && (ptw_own_req_i.tag == READ_TAG_W'(t))) begin
        check_start_q[t]  <= issue_count_q;
        check_beyond_q[t] <= PA_W'(request_region) >= regs_own_config_i.limit;
      end
    end
  end

  assign axi_own_resp.tag   = axi_own_resp_tag_i;
  assign axi_own_resp.data  = resp_data;
  assign axi_own_resp.error = axi_own_resp_error_i;

  // Environment
  own_config_t                 config_q;
  logic        [ENCLAVE_W-1:0] watched_q;
  logic                        bump_allowed_q;

  // The epoch unit lets a bump take effect only after a cycle with the hold up, nothing in
  // the checker's pipeline and no check sent again, and keeps the hold up in the broadcast cycle
  always_ff @(posedge clk_i) begin
    config_q       <= regs_own_config_i;
    watched_q      <= watched_i;
    bump_allowed_q <= epoch_hold_i && !own_epoch_busy_o && !own_epoch_resent_o;
  end

  always_comb begin
    if (rst_ni) begin
      assume (regs_own_config_i == config_q);
      assume (regs_own_config_i.enable);
      assume (regs_own_config_i.base[PA_W-1:PA_W-2] == 2'b00);
      assume (!epoch_bump_valid_i || (bump_allowed_q && epoch_hold_i));
      assume (watched_i == watched_q);
      assume (!req_fire || !check_open_q[ptw_own_req_i.tag]);
      assume (!axi_own_resp_valid_i || read_open_q[axi_own_resp_tag_i]);
      if (axi_own_resp_valid_i && !resp_addr[TABLE_FLAG]) begin
        assume ((axi_own_resp_data_i[1:0] == REGION_UNIFORM)
                || (axi_own_resp_data_i[1:0] == REGION_TABLE));
      end
    end
  end

  // No answer comes from data read before the latest register write. An entry of the watched
  // enclave, or any entry for it as requester, was read after its latest bump, and no bump of
  // it came between a descriptor and its word. A table-page check ignores host bumps.
  logic                 answer_valid;
  logic                 answer_word;
  logic                 answer_watched;
  logic                 host_ignored;
  logic [  COUNT_W-1:0] entry_mark;
  logic [  COUNT_W-1:0] descriptor_mark;
  logic [  COUNT_W-1:0] word_mark;
  logic [ENCLAVE_W-1:0] answer_requester;

  assign answer_valid = rst_ni && own_ptw_resp_valid_o && !own_ptw_resp_o.error
                        && own_ptw_resp_o.entry.owned;
  assign answer_word = own_ptw_resp_o.granule == GRANULE_4K;
  assign answer_requester = check_enclave_q[own_ptw_resp_o.tag];
  assign host_ignored = check_table_q[own_ptw_resp_o.tag] && (watched_i == '0);
  assign answer_watched = (own_ptw_resp_o.entry.owner == watched_i)
                          || (answer_requester == watched_i);
  assign descriptor_mark = own_ptw_resp_o.entry.key[KEY_W-1-:COUNT_W];
  assign word_mark = {own_ptw_resp_o.entry.state, own_ptw_resp_o.entry.reserved};
  assign entry_mark = answer_word ? word_mark : descriptor_mark;

  always_comb begin
    if (answer_valid) begin
      answer_current : assert (own_ptw_resp_o.entry.key[COUNT_W-1:0] == register_count_q);
      if (answer_watched && !host_ignored) begin
        answer_after_bump : assert (entry_mark == watched_count_q);
      end
      if (answer_word && !host_ignored) begin
        word_after_descriptor : assert (word_mark == descriptor_mark);
      end
    end
  end

  // A free answer comes from reads that followed the check's start: for a word, both the word
  // and its descriptor
  logic answer_free;

  assign answer_free = rst_ni && own_ptw_resp_valid_o && !own_ptw_resp_o.error
                       && !own_ptw_resp_o.entry.owned && !check_beyond_q[own_ptw_resp_o.tag];

  always_comb begin
    if (answer_free) begin
      free_entry_fresh :
      assert (!number_before(
          own_ptw_resp_o.entry.owner, check_start_q[own_ptw_resp_o.tag]
      ) && (!answer_word || !number_before(
          own_ptw_resp_o.entry.key, check_start_q[own_ptw_resp_o.tag]
      )));
    end
  end

  // Witnesses for the freshness check, which pgo_own_cover.sby reaches (a proof in bmc mode
  // drops covers). A free answer to a check that started after a table read is the case
  // that the check guards, and a free answer from a word the only one that tests the key.
  logic answer_started_late;
  logic slot_went_back;

  assign answer_started_late = check_start_q[own_ptw_resp_o.tag] != '0;
  assign slot_went_back = u_dut.slot_back != '0;

  always_comb begin
    free_answer_seen : cover (answer_free);
    free_word_answer_seen : cover (answer_free && answer_word);
    free_answer_started_late_seen : cover (answer_free && answer_started_late);
    slot_went_back_seen : cover (rst_ni && slot_went_back);
  end

  // Every answer closes an open check
  always_comb begin
    if (rst_ni && own_ptw_resp_valid_o) begin
      answer_open : assert (check_open_q[own_ptw_resp_o.tag]);
    end
  end

  // At most four table reads in flight, each tag used by one read at a time
  always_comb begin
    if (rst_ni) begin
      reads_bounded : assert ($countones(read_open_q) <= OWN_READS);
      if (read_fire) begin
        read_tag_free : assert (!read_open_q[own_axi_read_o.tag]);
        read_key_zero : assert (own_axi_read_o.key == '0);
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{own_ptw_resp_o.granule};

endmodule
