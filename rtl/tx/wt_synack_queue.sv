// SYN-ACK queue. Entries are allocated in order when a SYN arrives, filled by the
// builder a few cycles later and released at the head once the SYN's status says
// it was good. A bad entry is skipped at the head. Each entry holds two beats in
// two RAMs whose read registers drive the output, so a stalled beat stays put.
module wt_synack_queue #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type beat_t = wt_synp_pkg::wt_beat_t,
    localparam int unsigned ENTRY_W = $clog2(CFG.synack_queue_frames),
    localparam int unsigned LENGTH_W = 7
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            alloc_valid,
    output logic  [            ENTRY_W-1:0] alloc_entry,
    output logic                            full,
    input  logic                            status_valid,
    input  logic  [            ENTRY_W-1:0] status_entry,
    input  logic                            status_good,
    input  logic                            write_valid,
    input  logic  [            ENTRY_W-1:0] write_entry,
    input  logic  [wt_synp_pkg::DATA_W-1:0] write_low,
    input  logic  [wt_synp_pkg::DATA_W-1:0] write_high,
    input  logic  [           LENGTH_W-1:0] write_length,
    output logic                            out_valid,
    input  logic                            out_ready,
    output beat_t                           out_beat
);

  import wt_synp_pkg::*;

  localparam int unsigned DEPTH = CFG.synack_queue_frames;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned BEAT_BYTES = KEEP_W;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic [DATA_W-1:0]   data;
  } low_entry_t;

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
      if (write_valid) two_beats_q[write_entry] <= write_length > LENGTH_W'(BEAT_BYTES);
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

      // The head entry stays allocated until its last beat is read, because a
      // stalled output would otherwise see its high beat overwritten.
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

  // beat store
  low_entry_t low_read;
  logic [DATA_W-1:0] high_read;

  wt_ram_1r1w #(
      .WIDTH($bits(low_entry_t)),
      .DEPTH(DEPTH)
  ) u_low_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_entry),
      .wr_data({write_length, write_low}),
      .rd_en  (read_low),
      .rd_addr(head),
      .rd_data(low_read)
  );

  wt_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_high_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_entry),
      .wr_data(write_high),
      .rd_en  (read_high),
      .rd_addr(head),
      .rd_data(high_read)
  );

  // output beat
  function automatic logic [KEEP_W-1:0] keep_mask(input logic [LENGTH_W-1:0] bytes);
    return (bytes >= LENGTH_W'(BEAT_BYTES)) ? '1 : (KEEP_W'(1) << bytes) - KEEP_W'(1);
  endfunction

  always_comb begin
    out_beat = '0;
    if (out_high_q) begin
      out_beat.data = high_read;
      out_beat.keep = keep_mask(low_read.length - LENGTH_W'(BEAT_BYTES));
      out_beat.last = 1'b1;
    end else begin
      out_beat.data = low_read.data;
      out_beat.keep = keep_mask(low_read.length);
      out_beat.last = low_read.length <= LENGTH_W'(BEAT_BYTES);
    end
  end

  assign out_valid = out_valid_q;

  if (DEPTH != 2 ** ENTRY_W) begin : g_depth_check
    $error("wt_synack_queue needs a power-of-two depth");
  end

  // assertions
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !full);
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

endmodule
