// Nothing lost, duplicated or reordered in the SYN-ACK queue, seen at its ports.
// The harness drives the entry numbers the way the builder does and follows one tracked entry.
module wt_synack_queue_formal #(
    parameter int unsigned FRAMES = 2,
    localparam int unsigned ENTRY_W = $clog2(FRAMES),
    localparam int unsigned WINDOW_BYTES = 2 * wt_synp_pkg::KEEP_W,
    localparam int unsigned LENGTH_W = 7
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc_request,
    input logic                          status_request,
    input logic                          status_good,
    input logic                          early_request,
    input logic [8*WINDOW_BYTES-1:0]     early_window,
    input logic [      LENGTH_W-1:0]     early_length,
    input logic [8*WINDOW_BYTES-1:0]     write_window,
    input logic                          out_ready,
    input logic                          track_now
);

  import wt_synp_pkg::*;

  localparam int unsigned SEQ_W = ENTRY_W + 3;
  localparam int unsigned BEAT_BYTES = KEEP_W;
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned WAIT_W = 5;
  // each older frame takes two beats at most, plus the read and the output register
  localparam int unsigned WAIT_BOUND = 2 * FRAMES + 3;

  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;

  logic [ENTRY_W-1:0] alloc_entry;
  logic full;
  logic out_valid;
  wt_beat_t out_beat;
  logic [WINDOW_BYTES-1:0] late_bytes;

  // entries in allocation order, as the builder names them
  logic [SEQ_W-1:0] allocated;
  logic [SEQ_W-1:0] statused;
  logic [SEQ_W-1:0] filled;
  logic alloc_valid;
  logic status_valid;
  logic early_valid;
  logic write_valid_q;
  logic [SEQ_W-1:0] write_seq_q;

  assign alloc_valid  = alloc_request && !full;
  assign status_valid = status_request && ((statused != allocated) || alloc_valid);
  assign early_valid  = early_request && (filled != allocated);

  logic [ENTRY_W-1:0] status_entry;
  logic [ENTRY_W-1:0] early_entry;
  logic [ENTRY_W-1:0] write_entry;

  assign status_entry = statused[ENTRY_W-1:0];
  assign early_entry  = filled[ENTRY_W-1:0];
  assign write_entry  = write_seq_q[ENTRY_W-1:0];

  // In the proof the DUT is an extern module and takes its depth from the same -G setting.
`ifdef FORMAL
  wt_synack_queue_formal_dut u_dut (
`else
  wt_synack_queue_formal_dut #(
      .FRAMES(FRAMES)
  ) u_dut (
`endif
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_entry (alloc_entry),
      .full        (full),
      .status_valid(status_valid),
      .status_entry(status_entry),
      .status_good (status_good),
      .early_valid (early_valid),
      .early_entry (early_entry),
      .early_window(early_window),
      .early_length(early_length),
      .write_valid (write_valid_q),
      .write_entry (write_entry),
      .write_window(write_window),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_beat    (out_beat),
      .late_bytes  (late_bytes)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated     <= '0;
      statused      <= '0;
      filled        <= '0;
      write_valid_q <= 1'b0;
      write_seq_q   <= '0;
    end else begin
      allocated     <= allocated + SEQ_W'(alloc_valid);
      statused      <= statused + SEQ_W'(status_valid);
      filled        <= filled + SEQ_W'(early_valid);
      write_valid_q <= early_valid;
      write_seq_q   <= filled;
    end
  end

  // delivered frames
  logic deliver;
  logic deliver_first;
  logic deliver_last;
  logic second_q;
  logic [SEQ_W-1:0] good_waiting;

  assign deliver = out_valid && out_ready;
  assign deliver_first = deliver && !second_q;
  assign deliver_last = deliver && out_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      good_waiting <= '0;
    end else begin
      if (deliver) second_q <= !out_beat.last;
      good_waiting <= good_waiting + SEQ_W'(status_valid && status_good) - SEQ_W'(deliver_last);
    end
  end

  // tracked entry
  logic capture;
  logic tracking;
  logic [SEQ_W-1:0] tracked_seq;
  logic [SEQ_W-1:0] ahead;
  logic tracked_statused;
  logic tracked_good;
  logic tracked_written;
  window_t tracked_window;
  logic [LENGTH_W-1:0] tracked_length;
  logic tracked_status_now;
  logic older_bad_now;
  logic tracked_out;
  logic [WAIT_W-1:0] wait_cycles;

  assign capture = alloc_valid && track_now && !tracking;
  assign tracked_status_now = status_valid
      && (tracking ? (statused == tracked_seq) : (capture && (statused == allocated)));
  assign older_bad_now = status_valid && !status_good && !tracked_status_now
      && (capture || (tracking && !tracked_statused));
  assign tracked_out = tracking && (ahead == '0) && deliver;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_seq <= '0;
      ahead <= '0;
      tracked_statused <= 1'b0;
      tracked_good <= 1'b0;
      tracked_written <= 1'b0;
      tracked_window <= '0;
      tracked_length <= '0;
      wait_cycles <= '0;
    end else begin
      if (capture) begin
        tracking <= 1'b1;
        tracked_seq <= allocated;
        ahead <= good_waiting + (allocated - statused) - SEQ_W'(older_bad_now)
            - SEQ_W'(deliver_last);
        tracked_statused <= 1'b0;
        tracked_written <= 1'b0;
      end else if (tracking) begin
        ahead <= ahead - SEQ_W'(older_bad_now) - SEQ_W'(deliver_last && (ahead != '0));
        if (tracked_out && out_beat.last) tracking <= 1'b0;
      end

      // a bad entry is never delivered, which the count of good entries checks
      if (tracked_status_now && !status_good) tracking <= 1'b0;
      if (tracked_status_now) begin
        tracked_statused <= 1'b1;
        tracked_good <= status_good;
      end
      for (int b = 0; b < WINDOW_BYTES; b++) begin
        if (tracking && early_valid && (filled == tracked_seq) && !late_bytes[b]) begin
          tracked_window[b] <= early_window[8*b+:8];
        end
        if (tracking && write_valid_q && (write_seq_q == tracked_seq) && late_bytes[b]) begin
          tracked_window[b] <= write_window[8*b+:8];
        end
      end
      if (tracking && early_valid && (filled == tracked_seq)) tracked_length <= early_length;
      if (tracking && write_valid_q && (write_seq_q == tracked_seq)) tracked_written <= 1'b1;

      // consecutive ready cycles once the tracked entry can leave
      if (tracking && tracked_statused && tracked_good && tracked_written && out_ready) begin
        if (wait_cycles != '1) wait_cycles <= wait_cycles + WAIT_W'(1);
      end else wait_cycles <= '0;
    end
  end

  // expected beats of the tracked entry
  wt_beat_t expected_beat;
  logic [LENGTH_W-1:0] left;

  always_comb begin
    left = second_q ? tracked_length - LENGTH_W'(BEAT_BYTES) : tracked_length;
    expected_beat = '0;
    expected_beat.data = second_q ? tracked_window[WINDOW_BYTES-1:BEAT_BYTES]
        : tracked_window[BEAT_BYTES-1:0];
    for (int i = 0; i < KEEP_W; i++) expected_beat.keep[i] = int'(left) > i;
    expected_beat.last = int'(left) <= BEAT_BYTES;
  end

`ifdef FORMAL
  logic past_valid = 1'b0;
  logic out_stall_q;
  wt_beat_t out_beat_q;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    out_stall_q <= rst_n && out_valid && !out_ready;
    out_beat_q  <= out_beat;
  end

  // Four bits stand for the rest, one of each beat in each of the two writes, because every
  // byte takes the same path.
  logic [WINDOW_BYTES-1:0] free_bytes;

  always_comb begin
    free_bytes = '0;
    free_bytes[0] = 1'b1;
    free_bytes[24] = 1'b1;
    free_bytes[64] = 1'b1;
    free_bytes[70] = 1'b1;
  end

  always_comb begin
    if (!past_valid)
      assume (!rst_n);
      else assume (rst_n);
    assume ((early_length >= LENGTH_W'(MIN_FRAME)) && (early_length <= LENGTH_W'(2 * BEAT_BYTES - 1)));
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      if (!free_bytes[b]) assume ((early_window[8*b+:8] == '0) && (write_window[8*b+:8] == '0));
      else assume ((early_window[8*b+1+:7] == '0) && (write_window[8*b+1+:7] == '0));
    end
  end

  always_comb begin
    if (rst_n) begin
      // entries in order, frames of one or two beats held under backpressure
      if (alloc_valid) assert (alloc_entry == allocated[ENTRY_W-1:0]);
      if (deliver_first) assert (good_waiting != '0);
      if (deliver && second_q) assert (out_beat.last);
      if (out_stall_q) assert (out_valid && (out_beat == out_beat_q));

      // the tracked entry leaves in its turn, only when good, with its bytes
      if (tracked_out) begin
        assert (tracked_statused && tracked_good && tracked_written);
        assert (out_beat == expected_beat);
      end
      assert (int'(wait_cycles) <= WAIT_BOUND);
    end
  end
`else
  // the stimulus keeps to the assumptions of the proof
  a_length_stimulus :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> early_length >= LENGTH_W'(MIN_FRAME));

  // entries in order, frames of one or two beats held under backpressure
  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> alloc_entry == allocated[ENTRY_W-1:0]);
  a_delivered_was_good :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_first |-> good_waiting != '0);
  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) deliver && second_q |-> out_beat.last);
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_beat));

  // the tracked entry leaves in its turn, only when good, with its bytes
  a_tracked_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_out |-> tracked_statused && tracked_good && tracked_written);
  a_tracked_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_out |-> out_beat == expected_beat);
  a_tracked_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && tracked_statused && tracked_good && tracked_written && out_ready [* WAIT_BOUND + 1]
      |-> !tracking || $past(tracked_out));
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_cycles) <= WAIT_BOUND);
`endif

endmodule
