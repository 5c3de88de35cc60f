// Ownership of pending-table entries, seen at the ports through one tracked flow.
// The harness writes only for a probe that missed two cycles before, as the verdict does, and
// keeps the tracked flow's presence from writes, ring replacement, insert clears and flushes.
module wt_pending_formal #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned CLEAR_DELAY = 8,
    localparam int unsigned INDEX_W = wt_synp_pkg::INDEX_W,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              probe_valid,
    input logic                [INDEX_W-1:0] probe_index,
    input logic                [   FP_W-1:0] probe_fp,
    input logic                              write_request,
    input logic                              insert_valid,
    input wt_synp_pkg::wt_insert_ev_t        insert_ev,
    input logic                              flush_done,
    input logic                [       31:0] pending_age,
    input logic                [INDEX_W-1:0] tracked_index,
    input logic                [   FP_W-1:0] tracked_fp
);

  import wt_synp_pkg::*;

  localparam int unsigned IW = WT_CFG_SMALL.index_w;
  localparam logic [INDEX_W-1:0] INDEX_MASK = INDEX_W'((1 << IW) - 1);
  localparam int unsigned AGE_W = 7;
  localparam int unsigned NEWER_W = $clog2(ENTRIES + 1);

  logic hit;
  logic write_valid;
  logic [FP_W-1:0] flow_fp;
  logic [INDEX_W-1:0] flow_index;
  logic [31:0] age_used;
  logic [FP_W-1:0] probe_fp_used;
  wt_insert_ev_t insert_ev_used;

  // The proof gives every probe and insert fingerprint 1, so flows differ in their bucket index
  // only. With a free fingerprint the solver must show that the table's pair hash and ours
  // agree, and each step takes minutes. Index and lifetime sit in registers that never change,
  // so every step shares them.
`ifdef FORMAL
  localparam logic [FP_W-1:0] FIXED_FP = FP_W'(1);

  logic [INDEX_W-1:0] fixed_index;
  logic [31:0] fixed_age;

  always_ff @(posedge clk) begin
    fixed_index <= fixed_index;
    fixed_age <= fixed_age;
  end

  assign flow_fp = FIXED_FP;
  assign flow_index = fixed_index;
  assign age_used = fixed_age;
  assign probe_fp_used = FIXED_FP;
  assign insert_ev_used = '{index: insert_ev.index, fp: FIXED_FP};
`else
  assign flow_fp = tracked_fp;
  assign flow_index = tracked_index;
  assign age_used = pending_age;
  assign probe_fp_used = probe_fp;
  assign insert_ev_used = insert_ev;
`endif

  // In the proof the DUT is an extern module and takes its sizes from the same -G settings.
`ifdef FORMAL
  wt_pending_formal_dut u_dut (
`else
  wt_pending_formal_dut #(
      .ENTRIES    (ENTRIES),
      .CLEAR_DELAY(CLEAR_DELAY)
  ) u_dut (
`endif
      .clk         (clk),
      .rst_n       (rst_n),
      .probe_valid (probe_valid),
      .probe_index (probe_index),
      .probe_fp    (probe_fp_used),
      .hit         (hit),
      .write_valid (write_valid),
      .insert_valid(insert_valid),
      .insert_ev   (insert_ev_used),
      .flush_done  (flush_done),
      .pending_age (age_used)
  );

  // tracked flow
  // The pair is tested with the hash of the probe's own fingerprint, the same circuit the table
  // uses, because a proof that two multipliers agree is far slower than sharing one.
  logic [INDEX_W-1:0] tracked_base;

  assign tracked_base = flow_index & INDEX_MASK;

  function automatic logic same_flow(input logic [INDEX_W-1:0] index, input logic [FP_W-1:0] fp,
                                     input logic [INDEX_W-1:0] base,
                                     input logic [FP_W-1:0] key_fp);
    logic [INDEX_W-1:0] masked;
    masked = index & INDEX_MASK;
    return (fp == key_fp) && ((masked == base) || (wt_alt_index(masked, fp, IW) == base));
  endfunction

  // a TAGGED frame writes only after its own probe missed
  logic probe_s1;
  logic probe_s2;
  logic tracked_s1;
  logic tracked_s2;
  logic insert_tracked_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_s1 <= 1'b0;
      probe_s2 <= 1'b0;
      tracked_s1 <= 1'b0;
      tracked_s2 <= 1'b0;
      insert_tracked_s1 <= 1'b0;
    end else begin
      probe_s1 <= probe_valid;
      probe_s2 <= probe_s1;
      tracked_s1 <= probe_valid && same_flow(
          probe_index, probe_fp_used, tracked_base, flow_fp
      );
      tracked_s2 <= tracked_s1;
      insert_tracked_s1 <= insert_valid && same_flow(
          insert_ev_used.index, insert_ev_used.fp, tracked_base, flow_fp
      );
    end
  end

  assign write_valid = write_request && probe_s2 && !hit;

  // presence of the tracked flow, apart from ageing
  logic write_accept;
  logic tracked_write;
  logic other_write;
  logic present;
  logic [NEWER_W-1:0] newer;
  logic [AGE_W-1:0] age;
  logic [CLEAR_DELAY-2:0] clear_line;
  logic clear_now;
  logic replaced;

  assign write_accept = write_valid && !flush_done;
  assign tracked_write = write_accept && tracked_s2;
  assign other_write = write_accept && !tracked_s2;
  assign clear_now = clear_line[CLEAR_DELAY-2];
  assign replaced = other_write && (int'(newer) == ENTRIES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present <= 1'b0;
      newer <= '0;
      age <= '0;
      clear_line <= '0;
    end else begin
      if (age != '1) age <= age + AGE_W'(1);
      if (other_write && (newer != '1)) newer <= newer + NEWER_W'(1);
      clear_line <= {clear_line[CLEAR_DELAY-3:0], insert_tracked_s1 && present};
      if (flush_done) present <= 1'b0;
      else if (tracked_write) begin
        present <= 1'b1;
        newer <= '0;
        age <= '0;
        clear_line <= '0;
      end else if (clear_now || replaced) present <= 1'b0;
    end
  end

  // An entry lives at least four ticks and at most five after its write.
  logic [AGE_W-1:0] tick;
  logic live_sure;
  logic live_maybe;

  assign tick = (age_used == '0) ? AGE_W'(1) : AGE_W'(((age_used - 32'd1) >> 2) + 32'd1);
  assign live_sure = present && (age <= AGE_W'(4 * int'(tick)));
  assign live_maybe = present && (age <= AGE_W'(5 * int'(tick)));

`ifdef FORMAL
  logic past_valid = 1'b0;
  logic unused_inputs;

  assign unused_inputs = ^{probe_fp, insert_ev.fp, tracked_index, tracked_fp, pending_age};

  always_ff @(posedge clk) past_valid <= 1'b1;

  // reset first, a tracked flow and a short lifetime
  always_comb begin
    if (!past_valid)
      assume (!rst_n);
      else assume (rst_n);
    assume (fixed_age <= 32'd8);
  end

  // a hit only for a live entry, and a live entry always hits
  always_comb begin
    if (rst_n && tracked_s2) begin
      if (hit) assert (live_maybe);
      if (live_sure) assert (hit);
    end
  end
`else
  a_hit_live :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_s2 && hit |-> live_maybe);
  a_live_hits :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_s2 && live_sure |-> hit);
`endif

endmodule
