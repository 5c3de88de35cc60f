// SYN-ACK queue. Entries are allocated in order when a SYN arrives, filled by the
// builder a few cycles later and released at the head once the SYN's status says
// it was good. A bad entry is skipped at the head. Each entry is kept in two RAMs,
// one for the bytes written in the window cycle and one for the late checksum
// bytes, and both are read together when the entry's first beat leaves.
module wt_synack_queue #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type beat_t = wt_synp_pkg::wt_beat_t,
    parameter logic [2*wt_synp_pkg::KEEP_W-1:0] LATE_BYTES = '0,
    localparam int unsigned ENTRY_W = $clog2(CFG.synack_queue_frames),
    localparam int unsigned LENGTH_W = 7
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              alloc_valid,
    output logic  [              ENTRY_W-1:0] alloc_entry,
    output logic                              full,
    input  logic                              status_valid,
    input  logic  [              ENTRY_W-1:0] status_entry,
    input  logic                              status_good,
    input  logic                              early_valid,
    input  logic  [              ENTRY_W-1:0] early_entry,
    input  logic  [2*wt_synp_pkg::DATA_W-1:0] early_window,
    input  logic  [             LENGTH_W-1:0] early_length,
    input  logic                              write_valid,
    input  logic  [              ENTRY_W-1:0] write_entry,
    input  logic  [2*wt_synp_pkg::DATA_W-1:0] write_window,
    output logic                              out_valid,
    input  logic                              out_ready,
    output beat_t                             out_beat
);

  import wt_synp_pkg::*;

  localparam int unsigned DEPTH = CFG.synack_queue_frames;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned BEAT_BYTES = KEEP_W;
  localparam int unsigned WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned LATE_COUNT = $countones(LATE_BYTES);
  localparam int unsigned EARLY_COUNT = WINDOW_BYTES - LATE_COUNT;

  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic [EARLY_COUNT-1:0][7:0] bytes;
  } early_entry_t;

  // byte packing
  function automatic logic [EARLY_COUNT-1:0][7:0] pack_early(input window_t window);
    int k = 0;
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      if (!LATE_BYTES[b]) begin
        pack_early[k] = window[b];
        k++;
      end
    end
  endfunction

  function automatic logic [LATE_COUNT-1:0][7:0] pack_late(input window_t window);
    int k = 0;
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      if (LATE_BYTES[b]) begin
        pack_late[k] = window[b];
        k++;
      end
    end
  endfunction

  function automatic window_t unpack(input logic [EARLY_COUNT-1:0][7:0] early,
                                     input logic [LATE_COUNT-1:0][7:0] late);
    int early_index = 0;
    int late_index = 0;
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      if (LATE_BYTES[b]) begin
        unpack[b] = late[late_index];
        late_index++;
      end else begin
        unpack[b] = early[early_index];
        early_index++;
      end
    end
  endfunction

  // pointers
  logic [COUNT_W-1:0] alloc_ptr_q;
  logic [COUNT_W-1:0] written_ptr_q;
  logic [COUNT_W-1:0] head_ptr_q;
  logic [ENTRY_W-1:0] head;

  assign alloc_entry = alloc_ptr_q[ENTRY_W-1:0];
  assign full = (alloc_ptr_q - head_ptr_q) == COUNT_W'(DEPTH);
  assign head = head_ptr_q[ENTRY_W-1:0];

  // per-entry state
  logic [DEPTH-1:0] status_done_q;
  logic [DEPTH-1:0] status_good_q;
  logic [DEPTH-1:0] two_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_done_q <= '0;
      status_good_q <= '0;
      two_beats_q   <= '0;
    end else begin
      if (alloc_valid) status_done_q[alloc_entry] <= 1'b0;
      if (status_valid) begin
        status_done_q[status_entry] <= 1'b1;
        status_good_q[status_entry] <= status_good;
      end
      if (early_valid) two_beats_q[early_entry] <= early_length > LENGTH_W'(BEAT_BYTES);
    end
  end

  // head release
  logic head_written;
  logic head_ready;
  logic head_bad;
  logic high_pending_q;
  logic out_valid_q;
  logic out_high_q;
  logic advance;
  logic read_low;
  logic read_high;
  logic skip;

  assign head_written = head_ptr_q != written_ptr_q;
  assign head_ready = head_written && status_done_q[head] && status_good_q[head];
  assign head_bad = head_written && status_done_q[head] && !status_good_q[head];
  assign advance = !out_valid_q || out_ready;
  assign read_high = advance && high_pending_q;
  assign read_low = advance && !high_pending_q && head_ready;
  assign skip = !high_pending_q && head_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      written_ptr_q <= '0;
      head_ptr_q <= '0;
      high_pending_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_high_q <= 1'b0;
    end else begin
      if (alloc_valid) alloc_ptr_q <= alloc_ptr_q + COUNT_W'(1);
      if (write_valid) written_ptr_q <= written_ptr_q + COUNT_W'(1);

      // We keep the head entry allocated until its last beat has left, so that
      // queue occupancy and drops do not depend on how the entry is stored.
      if (skip || read_high || (read_low && !two_beats_q[head]))
        head_ptr_q <= head_ptr_q + COUNT_W'(1);
      if (read_low) high_pending_q <= two_beats_q[head];
      else if (read_high) high_pending_q <= 1'b0;

      if (advance) begin
        out_valid_q <= read_low || read_high;
        out_high_q  <= read_high;
      end
    end
  end

  // entry store
  early_entry_t early_read;
  logic [LATE_COUNT-1:0][7:0] late_read;

  wt_ram_1r1w #(
      .WIDTH($bits(early_entry_t)),
      .DEPTH(DEPTH)
  ) u_early_ram (
      .clk    (clk),
      .wr_en  (early_valid),
      .wr_addr(early_entry),
      .wr_data({early_length, pack_early(early_window)}),
      .rd_en  (read_low),
      .rd_addr(head),
      .rd_data(early_read)
  );

  wt_ram_1r1w #(
      .WIDTH(8 * LATE_COUNT),
      .DEPTH(DEPTH)
  ) u_late_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_entry),
      .wr_data(pack_late(write_window)),
      .rd_en  (read_low),
      .rd_addr(head),
      .rd_data(late_read)
  );

  // output beat
  window_t entry_bytes;
  logic [LENGTH_W-1:0] beat_length;
  logic [KEEP_W/8-1:0] octet_full;
  logic [KEEP_W/8-1:0] octet_partial;
  logic [7:0] partial_keep;

  assign entry_bytes = unpack(early_read.bytes, late_read);

  // Bytes left from this beat on, decoded as whole octets plus a partial one.
  assign beat_length = out_high_q ? {1'b0, early_read.length[LENGTH_W-2:0]} : early_read.length;

  always_comb begin
    for (int i = 0; i < KEEP_W / 8; i++) begin
      octet_full[i] = beat_length[LENGTH_W-1] || int'(beat_length[5:3]) > i;
      octet_partial[i] = !beat_length[LENGTH_W-1] && int'(beat_length[5:3]) == i;
    end
    for (int i = 0; i < 8; i++) partial_keep[i] = int'(beat_length[2:0]) > i;
  end

  always_comb begin
    out_beat = '0;
    out_beat.data = out_high_q ? entry_bytes[WINDOW_BYTES-1:BEAT_BYTES] :
        entry_bytes[BEAT_BYTES-1:0];
    for (int i = 0; i < KEEP_W; i++) begin
      out_beat.keep[i] = octet_full[i/8] || octet_partial[i/8] && partial_keep[i%8];
    end
    out_beat.last = out_high_q || early_read.length <= LENGTH_W'(BEAT_BYTES);
  end

  assign out_valid = out_valid_q;

  if (DEPTH != 2 ** ENTRY_W) begin : g_depth_check
    $error("wt_synack_queue needs a power-of-two depth");
  end

  if (LATE_COUNT == 0 || LATE_COUNT >= WINDOW_BYTES) begin : g_late_check
    $error("wt_synack_queue needs both early and late bytes");
  end

  // assertions
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !full);
  a_early_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |=> write_valid && write_entry == $past(
      early_entry
  ));
  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_entry == written_ptr_q[ENTRY_W-1:0] && written_ptr_q != alloc_ptr_q);
  a_written_behind_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_ptr_q - written_ptr_q) <= COUNT_W'(DEPTH) &&
      (written_ptr_q - head_ptr_q) <= (alloc_ptr_q - head_ptr_q));
  a_status_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !(alloc_valid && alloc_entry == status_entry) |->
      !status_done_q[status_entry]);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
  a_high_after_low :
  assert property (@(posedge clk) disable iff (!rst_n) read_high |-> out_valid_q && !out_high_q);
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> early_length >= LENGTH_W'(MIN_FRAME));

endmodule
