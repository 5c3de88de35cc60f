// Proof harness of the reduced cuckoo filter.
// A shadow queue holds every accepted command until its completion, so completion order, echo
// and status are checked against it. A tracked flow (bucket pair and fingerprint, held constant)
// has a settled copy count kept at completions, which bounds the copies the filter may hold while
// commands are in flight, and each lookup of the flow is checked against those bounds.
module wt_cuckoo_formal #(
    parameter int unsigned STASH_ENTRIES = 4,
    parameter int unsigned MAX_RELOCATIONS = 8,
    parameter int unsigned DRAIN_LEVEL = 2,
    parameter bit CONTROL = 1'b1,
    parameter bit CONTENTS = 1'b1,
    parameter bit PROGRESS = 1'b0,
    parameter bit NARROW = 1'b0,
    parameter bit REACH = 1'b0,
    parameter int unsigned PROGRESS_BOUND = 48,
    localparam int unsigned INDEX_W = wt_synp_pkg::INDEX_W,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      lookup_valid,
    input wt_synp_pkg::wt_lookup_req_t               lookup_in,
    input logic                                      cmd_valid,
    input wt_synp_pkg::wt_cmd_t                      cmd_in,
    input logic                                      cpl_ready,
    input logic                        [INDEX_W-1:0] tracked_index,
    input logic                        [   FP_W-1:0] tracked_fp_in,
    input logic                        [   FP_W-1:0] other_fp_in
);

  import wt_synp_pkg::*;

  localparam int unsigned IW = WT_CFG_SMALL.index_w;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned OWNERS = 2;
  localparam int unsigned OWNER_COMMAND = 0;
  localparam int unsigned OWNER_CHAIN = 1;
  localparam int unsigned BANKS = BANKS_PER_GROUP;
  localparam int unsigned WORD_ID_W = BANK_SEL_W + IW - 5;
  localparam int unsigned ENTRIES = STASH_ENTRIES;
  localparam int unsigned STEP_W = $clog2(MAX_RELOCATIONS + 1);
  localparam logic [INDEX_W-1:0] INDEX_MASK = INDEX_W'((1 << IW) - 1);

  // one command in the engine and two in the completion FIFO
  localparam int unsigned OUTSTANDING = 3;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_CW = 3;
  localparam int unsigned QUEUE_PW = 2;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned COPIES_W = 6;

  // the lookup compares its slots this many cycles after the request
  localparam int unsigned COMPARE = 4;
  localparam int unsigned TAIL = L_LOOKUP - COMPARE;

  // The deep proof gives the two fingerprints fixed values and picks one with bit 0 of the
  // fingerprint field. With free fingerprints the solver must show in every step that the
  // filter's alternate-bucket hash and ours agree, which made each step twice as slow as the
  // one before.
`ifdef FORMAL
  localparam logic [FP_W-1:0] FIXED_TRACKED_FP = FP_W'(1);
  localparam logic [FP_W-1:0] FIXED_OTHER_FP = FP_W'(2);
`endif

  wt_lookup_req_t lookup_req;
  wt_cmd_t cmd;
  logic [FP_W-1:0] tracked_fp;
  logic [FP_W-1:0] other_fp;

  always_comb begin
    lookup_req = lookup_in;
    cmd = cmd_in;
    tracked_fp = tracked_fp_in;
    other_fp = other_fp_in;
`ifdef FORMAL
    if (NARROW) begin
      tracked_fp = FIXED_TRACKED_FP;
      other_fp = FIXED_OTHER_FP;
      lookup_req.fp = lookup_in.fp[0] ? FIXED_TRACKED_FP : FIXED_OTHER_FP;
      cmd.fp = cmd_in.fp[0] ? FIXED_TRACKED_FP : FIXED_OTHER_FP;
    end
`endif
  end

  logic hit_valid;
  wt_lookup_rsp_t hit_rsp;
  logic cmd_ready;
  logic cpl_valid;
  wt_cpl_t cpl;
  logic insert_valid;
  wt_insert_ev_t insert_ev;
  logic flush_done;
  wt_filter_status_t status;
  wt_filter_events_t events;
  logic [GROUPS-1:0] lookup_rd_valid;
  logic [GROUPS-1:0][BANK_SEL_W-1:0] lookup_rd_bank;
  logic [GROUPS-1:0] maint_rd_valid;
  logic [GROUPS-1:0][BANK_SEL_W-1:0] maint_rd_bank;
  logic maint_wr_valid;
  logic maint_wr_group;
  logic [BANK_SEL_W-1:0] maint_wr_bank;
  logic [GROUPS-1:0][BANKS-1:0] sweep_wr_valid;
  logic [GROUPS-1:0] cmd_rd_valid;
  logic [GROUPS-1:0][WORD_ID_W-1:0] cmd_rd_word;
  logic cmd_wr_valid;
  logic cmd_wr_group;
  logic [WORD_ID_W-1:0] cmd_wr_word;
  logic [GROUPS-1:0] chain_rd_valid;
  logic [GROUPS-1:0][WORD_ID_W-1:0] chain_rd_word;
  logic chain_wr_valid;
  logic chain_wr_group;
  logic [WORD_ID_W-1:0] chain_wr_word;
  logic chain_busy;
  logic chain_start;
  logic [STEP_W-1:0] chain_steps;
  logic sweep_active;
  logic [OWNERS-1:0][GROUPS-1:0] sb_held;
  logic [OWNERS-1:0][GROUPS-1:0][WORD_ID_W-1:0] sb_held_word;
  logic [ENTRIES-1:0] stash_used;
  logic [ENTRIES-1:0] stash_reserved;
  logic stash_full;
  logic victim_valid;
  logic lookup_cmp_valid;
  logic lookup_cmp_hit;

  // In the proofs the DUT is an extern module and takes its sizes from the same -G settings.
`ifdef FORMAL
  wt_cuckoo_formal_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (lookup_valid),
      .lookup_req      (lookup_req),
      .hit_valid       (hit_valid),
      .hit_rsp         (hit_rsp),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl             (cpl),
      .insert_valid    (insert_valid),
      .insert_ev       (insert_ev),
      .flush_done      (flush_done),
      .status          (status),
      .events          (events),
      .lookup_rd_valid (lookup_rd_valid),
      .lookup_rd_bank  (lookup_rd_bank),
      .maint_rd_valid  (maint_rd_valid),
      .maint_rd_bank   (maint_rd_bank),
      .maint_wr_valid  (maint_wr_valid),
      .maint_wr_group  (maint_wr_group),
      .maint_wr_bank   (maint_wr_bank),
      .sweep_wr_valid  (sweep_wr_valid),
      .cmd_rd_valid    (cmd_rd_valid),
      .cmd_rd_word     (cmd_rd_word),
      .cmd_wr_valid    (cmd_wr_valid),
      .cmd_wr_group    (cmd_wr_group),
      .cmd_wr_word     (cmd_wr_word),
      .chain_rd_valid  (chain_rd_valid),
      .chain_rd_word   (chain_rd_word),
      .chain_wr_valid  (chain_wr_valid),
      .chain_wr_group  (chain_wr_group),
      .chain_wr_word   (chain_wr_word),
      .chain_busy      (chain_busy),
      .chain_start     (chain_start),
      .chain_steps     (chain_steps),
      .sweep_active    (sweep_active),
      .sb_held         (sb_held),
      .sb_held_word    (sb_held_word),
      .stash_used      (stash_used),
      .stash_reserved  (stash_reserved),
      .stash_full      (stash_full),
      .victim_valid    (victim_valid),
      .lookup_cmp_valid(lookup_cmp_valid),
      .lookup_cmp_hit  (lookup_cmp_hit)
  );
`else
  wt_cuckoo_formal_dut #(
      .STASH_ENTRIES  (STASH_ENTRIES),
      .MAX_RELOCATIONS(MAX_RELOCATIONS),
      .DRAIN_LEVEL    (DRAIN_LEVEL)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (lookup_valid),
      .lookup_req      (lookup_req),
      .hit_valid       (hit_valid),
      .hit_rsp         (hit_rsp),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl             (cpl),
      .insert_valid    (insert_valid),
      .insert_ev       (insert_ev),
      .flush_done      (flush_done),
      .status          (status),
      .events          (events),
      .lookup_rd_valid (lookup_rd_valid),
      .lookup_rd_bank  (lookup_rd_bank),
      .maint_rd_valid  (maint_rd_valid),
      .maint_rd_bank   (maint_rd_bank),
      .maint_wr_valid  (maint_wr_valid),
      .maint_wr_group  (maint_wr_group),
      .maint_wr_bank   (maint_wr_bank),
      .sweep_wr_valid  (sweep_wr_valid),
      .cmd_rd_valid    (cmd_rd_valid),
      .cmd_rd_word     (cmd_rd_word),
      .cmd_wr_valid    (cmd_wr_valid),
      .cmd_wr_group    (cmd_wr_group),
      .cmd_wr_word     (cmd_wr_word),
      .chain_rd_valid  (chain_rd_valid),
      .chain_rd_word   (chain_rd_word),
      .chain_wr_valid  (chain_wr_valid),
      .chain_wr_group  (chain_wr_group),
      .chain_wr_word   (chain_wr_word),
      .chain_busy      (chain_busy),
      .chain_start     (chain_start),
      .chain_steps     (chain_steps),
      .sweep_active    (sweep_active),
      .sb_held         (sb_held),
      .sb_held_word    (sb_held_word),
      .stash_used      (stash_used),
      .stash_reserved  (stash_reserved),
      .stash_full      (stash_full),
      .victim_valid    (victim_valid),
      .lookup_cmp_valid(lookup_cmp_valid),
      .lookup_cmp_hit  (lookup_cmp_hit)
  );
`endif

  // tracked flow
  logic [INDEX_W-1:0] tracked_base;
  logic [INDEX_W-1:0] tracked_alt;

  assign tracked_base = tracked_index & INDEX_MASK;
  assign tracked_alt  = wt_alt_index(tracked_base, tracked_fp, IW);

  // every input is an argument, so that simulation re-evaluates callers on any change
  function automatic logic same_flow(input logic [INDEX_W-1:0] index, input logic [FP_W-1:0] fp,
                                     input logic [INDEX_W-1:0] base, input logic [INDEX_W-1:0] alt,
                                     input logic [FP_W-1:0] flow_fp);
    logic [INDEX_W-1:0] masked;
    masked = index & INDEX_MASK;
    return (fp == flow_fp) && ((masked == base) || (masked == alt));
  endfunction

  function automatic logic is_bad(input wt_opcode_e opcode, input logic [FP_W-1:0] fp,
                                  input logic bad);
    return bad || (opcode > OP_FLUSH)
        || (((opcode == OP_INSERT) || (opcode == OP_DELETE)) && (fp == '0));
  endfunction

  // shadow queue of accepted commands
  logic accept;
  logic complete;
  wt_cmd_t queue_cmd[QUEUE];
  logic [QUEUE-1:0][AGE_W-1:0] queue_age;
  logic [QUEUE_CW-1:0] queue_count;
  wt_cmd_t head;
  logic head_bad;
  logic head_tracked;

  assign accept = cmd_valid && cmd_ready;

  // side outputs that no property here needs
  logic unused_outputs;

  assign unused_outputs = ^{insert_valid, insert_ev, flush_done, status, events, other_fp};
  assign complete = cpl_valid && cpl_ready;
  assign head = queue_cmd[0];
  assign head_bad = is_bad(head.opcode, head.fp, head.bad);
  assign head_tracked = !head_bad && same_flow(
      head.index, head.fp, tracked_base, tracked_alt, tracked_fp
  );

  // entries move up one place at a completion
  logic [QUEUE-1:0][AGE_W-1:0] next_age;
  logic [QUEUE_PW-1:0] tail;

  assign tail = QUEUE_PW'(queue_count - QUEUE_CW'(complete));

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      next_age[i] = (complete && (i < QUEUE - 1)) ? queue_age[i+1] : queue_age[i];
      if (next_age[i] != '1) next_age[i] = next_age[i] + AGE_W'(1);
    end
    if (accept) next_age[tail] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
      queue_age   <= '0;
    end else begin
      queue_count <= queue_count + QUEUE_CW'(accept) - QUEUE_CW'(complete);
      queue_age   <= next_age;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      for (int i = 0; i < QUEUE - 1; i++) queue_cmd[i] <= queue_cmd[i+1];
    end
    if (accept) queue_cmd[tail] <= cmd;
  end

  // copies of the tracked flow
  logic [COPIES_W-1:0] settled;
  logic [COPIES_W-1:0] inserts_ahead;
  logic [COPIES_W-1:0] deletes_ahead;
  logic flush_ahead;
  logic live_low;
  logic live_none;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (complete && !head_bad) begin
      if (head.opcode == OP_FLUSH) settled <= '0;
      else if (head_tracked && (head.opcode == OP_INSERT) && (cpl.status == STATUS_DONE)) begin
        settled <= settled + COPIES_W'(1);
      end else if (head_tracked && (head.opcode == OP_DELETE) && (cpl.status == STATUS_DONE)) begin
        settled <= settled - COPIES_W'(1);
      end
    end
  end

  always_comb begin
    inserts_ahead = '0;
    deletes_ahead = '0;
    flush_ahead   = 1'b0;
    for (int i = 0; i < QUEUE; i++) begin
      if (i < int'(queue_count) && !is_bad(
              queue_cmd[i].opcode, queue_cmd[i].fp, queue_cmd[i].bad
          )) begin
        if (same_flow(
                queue_cmd[i].index, queue_cmd[i].fp, tracked_base, tracked_alt, tracked_fp
            )) begin
          if (queue_cmd[i].opcode == OP_INSERT) inserts_ahead = inserts_ahead + COPIES_W'(1);
          if (queue_cmd[i].opcode == OP_DELETE) deletes_ahead = deletes_ahead + COPIES_W'(1);
        end
        if (queue_cmd[i].opcode == OP_FLUSH) flush_ahead = 1'b1;
      end
    end
  end

  // at least one copy, or none at all, whatever the commands in flight have done
  assign live_low  = !flush_ahead && (settled > deletes_ahead);
  assign live_none = (settled == '0) && (inserts_ahead == '0);

  // lookups of the tracked flow, with the bound held over the whole lookup
  logic lookup_tracked;
  logic [L_LOOKUP-1:0] expect_hit;
  logic [L_LOOKUP-1:0] expect_miss;
  logic check_hit;
  logic check_miss;

  assign lookup_tracked = lookup_valid && same_flow(
      lookup_req.index, lookup_req.fp, tracked_base, tracked_alt, tracked_fp
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_hit  <= '0;
      expect_miss <= '0;
    end else begin
      expect_hit <= {
        expect_hit[L_LOOKUP-2:0] & {(L_LOOKUP - 1) {live_low}}, lookup_tracked && live_low
      };
      expect_miss <= {
        expect_miss[L_LOOKUP-2:0] & {(L_LOOKUP - 1) {live_none}}, lookup_tracked && live_none
      };
    end
  end

  // answers come L_LOOKUP cycles after the request
  assign check_hit  = expect_hit[L_LOOKUP-1] && live_low;
  assign check_miss = expect_miss[L_LOOKUP-1] && live_none;

  // The deep proof checks the compare stage, which the answer only delays.
  logic compare_hit;
  logic compare_miss;
  logic [TAIL-1:0] tail_valid;
  logic [TAIL-1:0] tail_hit;

  assign compare_hit  = expect_hit[COMPARE-1] && live_low;
  assign compare_miss = expect_miss[COMPARE-1] && live_none;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid <= '0;
      tail_hit   <= '0;
    end else begin
      tail_valid <= {tail_valid[TAIL-2:0], lookup_cmp_valid};
      tail_hit   <= {tail_hit[TAIL-2:0], lookup_cmp_valid && lookup_cmp_hit};
    end
  end

  // expected completion status
  logic status_ok;

  always_comb begin
    status_ok = 1'b0;
    if (head_bad) status_ok = (cpl.status == STATUS_BAD_COMMAND);
    else if (head.opcode == OP_INSERT) begin
      status_ok = (cpl.status == STATUS_DONE) || (cpl.status == STATUS_FULL);
    end else if (head.opcode == OP_DELETE) begin
      status_ok = (cpl.status == STATUS_DONE) || (cpl.status == STATUS_NOT_FOUND);
      if (CONTENTS && head_tracked) begin
        status_ok = (cpl.status == ((settled == '0) ? STATUS_NOT_FOUND : STATUS_DONE));
      end
    end else status_ok = (cpl.status == STATUS_DONE);
  end

  // bank ports
  logic [GROUPS-1:0] lookup_clash;
  logic [GROUPS-1:0] port_clash;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      lookup_clash[g] = lookup_rd_valid[g] && (
          (maint_rd_valid[g] && (maint_rd_bank[g] == lookup_rd_bank[g]))
          || (maint_wr_valid && (maint_wr_group == 1'(g)) && (maint_wr_bank == lookup_rd_bank[g]))
          || sweep_wr_valid[g][lookup_rd_bank[g]]);
      port_clash[g] = maint_rd_valid[g] && maint_wr_valid && (maint_wr_group == 1'(g))
          && (maint_wr_bank == maint_rd_bank[g]);
    end
  end

  // word ownership
  logic [GROUPS-1:0] shared_word;
  logic [GROUPS-1:0] command_reads_chain_word;
  logic [GROUPS-1:0] chain_reads_command_word;
  logic command_writes_own_word;
  logic chain_writes_own_word;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      shared_word[g] = sb_held[OWNER_COMMAND][g] && sb_held[OWNER_CHAIN][g]
          && (sb_held_word[OWNER_COMMAND][g] == sb_held_word[OWNER_CHAIN][g]);
      command_reads_chain_word[g] = cmd_rd_valid[g] && sb_held[OWNER_CHAIN][g]
          && (sb_held_word[OWNER_CHAIN][g] == cmd_rd_word[g]);
      chain_reads_command_word[g] = chain_rd_valid[g] && sb_held[OWNER_COMMAND][g]
          && (sb_held_word[OWNER_COMMAND][g] == chain_rd_word[g]);
    end
  end

  assign command_writes_own_word = sb_held[OWNER_COMMAND][cmd_wr_group]
      && (sb_held_word[OWNER_COMMAND][cmd_wr_group] == cmd_wr_word);
  assign chain_writes_own_word = sb_held[OWNER_CHAIN][chain_wr_group]
      && (sb_held_word[OWNER_CHAIN][chain_wr_group] == chain_wr_word);

`ifdef FORMAL
  logic past_valid = 1'b0;
  logic cmd_stall_q;
  wt_cmd_t cmd_q;
  logic lookup_q;
  logic [INDEX_W-1:0] tracked_index_q;
  logic [FP_W-1:0] tracked_fp_q;
  logic [FP_W-1:0] other_fp_q;
  logic [L_LOOKUP-1:0] lookups_in_flight;

  always_ff @(posedge clk) begin
    past_valid        <= 1'b1;
    cmd_stall_q       <= rst_n && cmd_valid && !cmd_ready;
    cmd_q             <= cmd;
    lookup_q          <= lookup_valid;
    tracked_index_q   <= tracked_index;
    tracked_fp_q      <= tracked_fp;
    other_fp_q        <= other_fp;
    lookups_in_flight <= rst_n ? {lookups_in_flight[L_LOOKUP-2:0], lookup_valid} : '0;
  end

  // reset in the first cycle, a held command and a constant tracked flow
  always_comb begin
    if (!past_valid)
      assume (!rst_n);
      else assume (rst_n);
    if (cmd_stall_q) assume (cmd_valid && (cmd == cmd_q));
    assume (tracked_fp != '0);
  end

  a_tracked_constant :
  assume property (@(posedge clk)
      !past_valid || ((tracked_index == tracked_index_q) && (tracked_fp == tracked_fp_q)));

  // Deep runs keep to the tracked pair and two fingerprints, so that few inserts fill it, and
  // look up only the tracked flow, one lookup at a time.
  if (NARROW) begin : g_narrow_assume
    always_comb begin
      assume ((other_fp != '0) && (other_fp != tracked_fp) && (other_fp == other_fp_q || !past_valid));
      assume (!cmd.bad && (cmd.opcode <= OP_FLUSH));
      assume ((cmd.fp == tracked_fp) || (cmd.fp == other_fp));
      assume (((cmd.index & INDEX_MASK) == tracked_base) || ((cmd.index & INDEX_MASK) == tracked_alt));
      assume ((lookup_req.fp == tracked_fp) || (lookup_req.fp == other_fp));
      if (lookup_valid) assume (lookup_tracked && (lookups_in_flight == '0));
    end
  end

  // progress needs a draining completion port and room between lookups
  if (PROGRESS) begin : g_progress_assume
    always_comb begin
      assume (cpl_ready);
      if (lookup_q) assume (!lookup_valid);
    end
  end

  if (CONTROL) begin : g_control_assert
    // exclusive ownership of bank words
    always_comb begin
      if (rst_n) begin
        assert (shared_word == '0);
        assert (command_reads_chain_word == '0);
        assert (chain_reads_command_word == '0);
        assert (!cmd_wr_valid || command_writes_own_word);
        assert (!chain_wr_valid || chain_writes_own_word);
        assert (!(cmd_wr_valid && chain_wr_valid));
      end
    end

    // lookups own their banks
    always_comb begin
      if (rst_n) begin
        assert (lookup_clash == '0);
        assert (port_clash == '0);
        assert (!sweep_active || (!maint_wr_valid && (maint_rd_valid == '0) && !chain_busy));
      end
    end

    // one chain and its stash reservation
    always_comb begin
      if (rst_n) begin
        assert (!chain_start || (!chain_busy && !victim_valid && !stash_full));
        assert (!victim_valid || chain_busy);
        assert ($countones(stash_reserved) == (victim_valid ? 1 : 0));
        assert ((stash_used & stash_reserved) == '0);
        assert (int'(chain_steps) <= MAX_RELOCATIONS);
      end
    end

    // the answer is the compare result, delayed
    always_comb begin
      if (rst_n) begin
        assert (hit_valid == tail_valid[TAIL-1]);
        assert (hit_rsp.hit == tail_hit[TAIL-1]);
      end
    end

    // completions in order, each once, with the right status
    always_comb begin
      if (rst_n) begin
        assert (int'(queue_count) <= OUTSTANDING);
        if (complete) begin
          assert (queue_count != '0);
          assert (cpl.opcode == head.opcode);
          assert (cpl.tag == head.tag);
          assert (cpl.index == head.index);
          assert (cpl.fp == head.fp);
          assert (cpl.internal == head.internal);
          assert (status_ok);
        end
      end
    end
  end

  // tracked flow: never a false negative, no hit without a copy
  if (CONTENTS) begin : g_contents_assert
    always_comb begin
      if (rst_n) begin
        if (check_hit) assert (hit_valid && hit_rsp.hit);
        if (check_miss) assert (hit_valid && !hit_rsp.hit);
        if (compare_hit) assert (lookup_cmp_valid && lookup_cmp_hit);
        if (compare_miss) assert (lookup_cmp_valid && !lookup_cmp_hit);
        if (complete) assert (status_ok);
      end
    end
  end

  // the first lookup of the tracked flow after its insert has completed
  if (REACH) begin : g_reach_cover
    always_comb begin
      if (rst_n) cover (compare_hit);
    end
  end

  // progress within the stated bound
  if (PROGRESS) begin : g_progress_assert
    always_comb begin
      if (rst_n && (queue_count != '0)) assert (int'(queue_age[0]) < PROGRESS_BOUND);
    end
  end
`else
  if (CONTROL) begin : g_control_assert
    // exclusive ownership of bank words
    a_word_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) shared_word == '0);
    a_command_read_free :
    assert property (@(posedge clk) disable iff (!rst_n) command_reads_chain_word == '0);
    a_chain_read_free :
    assert property (@(posedge clk) disable iff (!rst_n) chain_reads_command_word == '0);
    a_command_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_wr_valid |-> command_writes_own_word);
    a_chain_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n) chain_wr_valid |-> chain_writes_own_word);
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) !(cmd_wr_valid && chain_wr_valid));

    // lookups own their banks
    a_lookup_bank_alone :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_clash == '0);
    a_one_port_access :
    assert property (@(posedge clk) disable iff (!rst_n) port_clash == '0);
    a_sweep_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_active |-> !maint_wr_valid && (maint_rd_valid == '0) && !chain_busy);

    // one chain and its stash reservation
    a_chain_start_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_start |-> !chain_busy && !victim_valid && !stash_full);
    a_victim_in_chain :
    assert property (@(posedge clk) disable iff (!rst_n) victim_valid |-> chain_busy);
    a_one_reservation :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        stash_reserved
    ) == (victim_valid ? 1 : 0));
    a_used_not_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) (stash_used & stash_reserved) == '0);
    a_chain_length :
    assert property (@(posedge clk) disable iff (!rst_n) int'(chain_steps) <= MAX_RELOCATIONS);

    // the answer is the compare result, delayed
    a_answer_delayed :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_cmp_valid |-> ##(TAIL) hit_valid && (hit_rsp.hit == $past(
        lookup_cmp_hit, TAIL
    )));
    a_answer_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit_valid == tail_valid[TAIL-1] && hit_rsp.hit == tail_hit[TAIL-1]);

    // completions in order, each once, with the right status
    a_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= OUTSTANDING);
    a_completion_expected :
    assert property (@(posedge clk) disable iff (!rst_n) complete |-> queue_count != '0);
    a_completion_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        complete |-> cpl.opcode == head.opcode && cpl.tag == head.tag && cpl.index == head.index
        && cpl.fp == head.fp && cpl.internal == head.internal);
    a_completion_status :
    assert property (@(posedge clk) disable iff (!rst_n) complete |-> status_ok);
  end

  // tracked flow: never a false negative, no hit without a copy
  if (CONTENTS) begin : g_contents_assert
    a_no_false_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_tracked ##0 live_low [* L_LOOKUP + 1] |-> hit_valid && hit_rsp.hit);
    a_no_hit_without_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_tracked ##0 live_none [* L_LOOKUP + 1] |-> hit_valid && !hit_rsp.hit);
    a_compare_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_tracked ##0 live_low [* COMPARE + 1] |-> lookup_cmp_valid && lookup_cmp_hit);
    a_compare_miss :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_tracked ##0 live_none [* COMPARE + 1] |-> lookup_cmp_valid && !lookup_cmp_hit);
    a_compare_expected_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        compare_hit |-> lookup_cmp_valid && lookup_cmp_hit);
    a_compare_expected_miss :
    assert property (@(posedge clk) disable iff (!rst_n)
        compare_miss |-> lookup_cmp_valid && !lookup_cmp_hit);
    a_expected_hit :
    assert property (@(posedge clk) disable iff (!rst_n) check_hit |-> hit_valid && hit_rsp.hit);
    a_expected_miss :
    assert property (@(posedge clk) disable iff (!rst_n) check_miss |-> hit_valid && !hit_rsp.hit);
  end

  // progress within the stated bound
  if (PROGRESS) begin : g_progress_assert
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count != '0 |-> int'(queue_age[0]) < PROGRESS_BOUND);
  end
`endif

endmodule
