// Pending table of tagged ACKs awaiting their insert
//
// Each entry holds a bucket pair and fingerprint, stored as the member of the
// pair whose group bit is clear, so one compare per entry covers both
// members. A probe compares against every entry one cycle before the verdict,
// and the entry written in that cycle is added by a bypass compare. Entries
// are allocated circularly, and an expiry pointer walks them in write order
// because write order is also expiry order.
module wt_pending #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type insert_ev_t = wt_synp_pkg::wt_insert_ev_t,
    localparam int unsigned TIME_W = 32
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  probe_valid,
    input  logic       [wt_synp_pkg::INDEX_W-1:0] probe_index,
    input  logic       [   wt_synp_pkg::FP_W-1:0] probe_fp,
    output logic                                  hit,
    input  logic                                  write_valid,
    input  logic                                  insert_valid,
    input  insert_ev_t                            insert_ev,
    input  logic                                  flush_done,
    input  logic       [              TIME_W-1:0] pending_age
);

  import wt_synp_pkg::*;

  localparam int unsigned ENTRIES = CFG.pending_entries;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned PAIR_W = CFG.index_w - 1;
  localparam int unsigned PAIR_KEY_W = FP_W + PAIR_W;
  localparam int unsigned CLEAR_DELAY = CFG.pending_clear_delay;
  localparam logic [ENTRIES-1:0] FIRST_SLOT = 1;

  typedef logic [PAIR_KEY_W-1:0] key_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [TIME_W-1:0] time_t;

  // the member of the pair with the group bit clear, and the fingerprint
  function automatic key_t pair_key(input logic [INDEX_W-1:0] index, input logic [FP_W-1:0] fp);
    // reduced filters use only the low bits of the hash
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FP_HASH_W-1:0] fp_hash;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PAIR_W-1:0] member;
    fp_hash = wt_fp_hash(fp);
    member  = index[PAIR_W-1:0];
    if (index[PAIR_W]) member = member ^ fp_hash[PAIR_W-1:0];
    return {fp, member};
  endfunction

  key_t entry_key[ENTRIES];
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_valid_next;
  logic [ENTRIES-1:0] write_sel;
  logic [ENTRIES-1:0] expire_sel;

  // probe pipeline
  logic probe_s1;
  logic probe_s2;
  key_t key_s1;
  key_t key_s2;
  logic [ENTRIES-1:0] match_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_s1 <= 1'b0;
      probe_s2 <= 1'b0;
    end else begin
      probe_s1 <= probe_valid;
      probe_s2 <= probe_s1;
    end
  end

  always_ff @(posedge clk) begin
    key_s1 <= pair_key(probe_index, probe_fp);
    key_s2 <= key_s1;
    for (int unsigned i = 0; i < ENTRIES; i++) match_s2[i] <= (entry_key[i] == key_s1);
  end

  // bypass of the entry written last cycle
  // The write pointer has moved on since, so the slot is one place behind it.
  logic last_write;
  key_t last_key;
  logic [ENTRIES-1:0] last_onehot;
  logic [ENTRIES-1:0] hit_vector;

  assign last_onehot = last_write ? {write_sel[0], write_sel[ENTRIES-1:1]} : '0;

  assign hit_vector = ((match_s2 & ~last_onehot) | ((last_key == key_s2) ? last_onehot : '0)) &
      entry_valid;
  assign hit = probe_s2 && (hit_vector != '0);

  // delayed insert clears
  logic clear_valid;
  key_t clear_key;
  logic [ENTRIES-1:0] clear_vector;

  wt_delay_pipe #(
      .T              (key_t),
      .LATENCY        (CLEAR_DELAY),
      .RAM_MIN_LATENCY(CLEAR_DELAY + 1)
  ) u_insert_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (insert_valid),
      .in_data  (pair_key(insert_ev.index, insert_ev.fp)),
      .out_valid(clear_valid),
      .out_data (clear_key)
  );

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      clear_vector[i] = clear_valid && (entry_key[i] == clear_key);
    end
  end

  // time base and expiry window
  logic [TIME_W-1:0] now;
  logic [TIME_W-1:0] age_less_one;
  logic age_zero;
  logic [TIME_W-1:0] expiry_limit;
  logic limit_wrapped;

  // The limit is now minus the age, prepared one cycle early from the
  // previous time so that the head check is two compares and no subtract.
  // The all-ones term covers the cycle in which the time wraps to zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      age_less_one <= '0;
      age_zero <= 1'b1;
      expiry_limit <= '0;
      limit_wrapped <= 1'b0;
    end else begin
      now <= now + time_t'(1);
      age_less_one <= pending_age - time_t'(1);
      age_zero <= (pending_age == '0);
      expiry_limit <= now - age_less_one;
      limit_wrapped <= !age_zero && (now < age_less_one || now == '1);
    end
  end

  // allocation and expiry pointers
  // Both pointers are one-hot rings, so the head stamp and valid bit are read
  // through AND-OR selects and a write enables its entry with one gate.
  logic [COUNT_W-1:0] count;
  logic write_accept;
  logic head_live;
  logic head_due;
  logic head_after_now;
  logic head_within_limit;
  logic expire_advance;
  logic overwrite;
  logic advance;
  time_t entry_stamp[ENTRIES];
  time_t head_stamp;

  function automatic logic [ENTRIES-1:0] rotate(input logic [ENTRIES-1:0] sel);
    return {sel[ENTRIES-2:0], sel[ENTRIES-1]};
  endfunction

  always_comb begin
    head_stamp = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      head_stamp |= entry_stamp[i] & {TIME_W{expire_sel[i]}};
    end
  end

  assign write_accept = write_valid && !flush_done;
  assign head_live = (entry_valid & expire_sel) != '0;
  assign head_after_now = head_stamp > now;
  assign head_within_limit = head_stamp <= expiry_limit;
  assign head_due = limit_wrapped ? (head_after_now && head_within_limit) :
      (head_after_now || head_within_limit);
  assign expire_advance = (count != '0) && (!head_live || head_due);
  assign overwrite = write_accept && (count == COUNT_W'(ENTRIES));
  assign advance = expire_advance || overwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel <= FIRST_SLOT;
      expire_sel <= FIRST_SLOT;
      count <= '0;
    end else begin
      if (flush_done) expire_sel <= write_sel;
      else if (advance) expire_sel <= rotate(expire_sel);
      if (flush_done) begin
        count <= '0;
      end else begin
        if (write_accept) write_sel <= rotate(write_sel);
        count <= count + COUNT_W'(write_accept) - COUNT_W'(advance);
      end
    end
  end

  // entry state
  always_comb begin
    entry_valid_next = entry_valid & ~clear_vector;
    if (expire_advance) entry_valid_next = entry_valid_next & ~expire_sel;
    if (write_accept) entry_valid_next = entry_valid_next | write_sel;
    if (flush_done) entry_valid_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      last_write  <= 1'b0;
    end else begin
      entry_valid <= entry_valid_next;
      last_write  <= write_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (write_accept && write_sel[i]) begin
        entry_key[i]   <= key_s2;
        entry_stamp[i] <= now;
      end
    end
    last_key <= key_s2;
  end

  // invariants
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(ENTRIES));
  a_write_probed :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> probe_s2);
  a_write_new :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !hit);
  a_pointers_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_sel) && $onehot(expire_sel));
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |=> entry_valid == '0);

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] region;
  logic keys_unique;
  ptr_t expire_index;
  ptr_t offset;

  always_comb begin
    expire_index = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (expire_sel[i]) expire_index = ptr_t'(i);
    end
    offset = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      offset = ptr_t'(i) - expire_index;
      region[i] = COUNT_W'(offset) < count;
    end
    keys_unique = 1'b1;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_key[i] == entry_key[j]) keys_unique = 1'b0;
      end
    end
  end

  a_valid_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_valid & ~region) == '0);
  a_keys_unique :
  assert property (@(posedge clk) disable iff (!rst_n) keys_unique);
`endif

  if (ENTRIES != 2 ** PTR_W) begin : g_entries_check
    $error("wt_pending needs a power-of-two entry count");
  end

endmodule
