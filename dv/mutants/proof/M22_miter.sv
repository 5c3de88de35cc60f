// Product and mutant copies of the four-beat host FIFO side by side on the same inputs
module wt_m22_miter (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fwd_valid,
    input logic                              fwd_sof,
    input wt_synp_pkg::wt_beat_t             fwd_beat,
    input wt_synp_pkg::wt_host_meta_t        fwd_meta,
    input logic                       [14:0] max_frame_len,
    input logic                              host_rx_tready
);

  import wt_synp_pkg::*;

  localparam int unsigned ENTRY_W = META_W - INDEX_W - FP_W + 1 + KEEP_W + DATA_W;

  typedef struct packed {
    logic tvalid;
    logic [511:0] tdata;
    logic [63:0] tkeep;
    logic tlast;
    logic [META_W-1:0] tuser;
    wt_host_events_t events;
    logic accept;
    logic write_last;
    logic [63:0] write_keep;
    logic [META_W-1:0] write_meta;
    logic [50:0] control;
    logic [14:0] frame_cut;
    logic frame_open;
    logic [2:0] write_ptr;
    logic [2:0] read_ptr;
    logic [1:0][2:0] hold;
    logic [3:0][ENTRY_W-1:0] words;
  } side_t;

  side_t gold;
  side_t gate;

  wt_m22_gold u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_valid     (fwd_valid),
      .fwd_sof       (fwd_sof),
      .fwd_beat      (fwd_beat),
      .fwd_meta      (fwd_meta),
      .max_frame_len (max_frame_len),
      .host_rx_tvalid(gold.tvalid),
      .host_rx_tready(host_rx_tready),
      .host_rx_tdata (gold.tdata),
      .host_rx_tkeep (gold.tkeep),
      .host_rx_tlast (gold.tlast),
      .host_rx_tuser (gold.tuser),
      .events        (gold.events),
      .accept        (gold.accept),
      .write_last    (gold.write_last),
      .write_keep    (gold.write_keep),
      .write_meta    (gold.write_meta),
      .control       (gold.control),
      .frame_cut     (gold.frame_cut),
      .frame_open    (gold.frame_open),
      .write_ptr     (gold.write_ptr),
      .read_ptr      (gold.read_ptr),
      .hold          (gold.hold),
      .words         (gold.words)
  );

  wt_m22_gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_valid     (fwd_valid),
      .fwd_sof       (fwd_sof),
      .fwd_beat      (fwd_beat),
      .fwd_meta      (fwd_meta),
      .max_frame_len (max_frame_len),
      .host_rx_tvalid(gate.tvalid),
      .host_rx_tready(host_rx_tready),
      .host_rx_tdata (gate.tdata),
      .host_rx_tkeep (gate.tkeep),
      .host_rx_tlast (gate.tlast),
      .host_rx_tuser (gate.tuser),
      .events        (gate.events),
      .accept        (gate.accept),
      .write_last    (gate.write_last),
      .write_keep    (gate.write_keep),
      .write_meta    (gate.write_meta),
      .control       (gate.control),
      .frame_cut     (gate.frame_cut),
      .frame_open    (gate.frame_open),
      .write_ptr     (gate.write_ptr),
      .read_ptr      (gate.read_ptr),
      .hold          (gate.hold),
      .words         (gate.words)
  );

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // The run starts in reset. Later resets, the frame limit, the beats and Host RX
  // backpressure are all free. No framing of the forwarded stream is assumed,
  // so the result holds for the whole frames that the verdict delivers and for
  // any other stream.
  always_comb begin
    if (!past_valid) assume (!rst_n);
  end

  // The two RAMs start with independent unknown words, so the beat shown on
  // Host RX is compared only under tvalid, when it is a word written since reset.
  // The write side is compared only when a beat is written, because the cut
  // decode of a beat that is not accepted is never stored.
  always_comb begin
    assert (gate.tvalid == gold.tvalid);
    if (gold.tvalid) begin
      assert (gate.tdata == gold.tdata);
      assert (gate.tkeep == gold.tkeep);
      assert (gate.tlast == gold.tlast);
      assert (gate.tuser == gold.tuser);
    end
    assert (gate.events == gold.events);
    assert (gate.accept == gold.accept);
    if (gold.accept) begin
      assert (gate.write_last == gold.write_last);
      assert (gate.write_keep == gold.write_keep);
      assert (gate.write_meta == gold.write_meta);
    end
  end

  // RAM words written since reset
  // Until the fifth write after reset only the words below the write pointer
  // have been written, and from then on every word has.
  logic all_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) all_written <= 1'b0;
    else if (gold.write_ptr[2]) all_written <= 1'b1;
  end

  // Invariants that make the comparison inductive. The copies hold the same
  // registers, except a frame cut that no open frame uses, and the same word
  // wherever a word has been written. Until every word has been written, the
  // read pointer trails the delayed write pointers, so a read finds a written word.
  always_comb begin
    assert (gate.control == gold.control);
    if (gold.frame_open) assert (gate.frame_cut == gold.frame_cut);
    for (int word = 0; word < 4; word++) begin
      if (all_written || gold.write_ptr[2] || word < int'(gold.write_ptr))
        assert (gate.words[word] == gold.words[word]);
    end
    if (!all_written) begin
      assert (gold.read_ptr <= gold.hold[1]);
      assert (gold.hold[1] <= gold.hold[0]);
      assert (gold.hold[0] <= gold.write_ptr);
    end
  end

endmodule
