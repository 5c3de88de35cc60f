// MAC RX frame boundaries and the registered beat stream
module wt_rx_frame_track #(
    parameter type beat_t = wt_synp_pkg::wt_beat_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  rx_valid,
    input  beat_t rx_beat,
    output logic  rx_continues,
    output logic  beat_valid,
    output logic  beat_sof,
    output beat_t beat
);

  logic boundary;
  logic in_frame;
  logic rx_sof;
  logic rx_accept;

  // The boundary flag resets low, so a beat in the first cycle after reset
  // never starts a frame. It may be the tail of a frame that began in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) boundary <= 1'b0;
    else boundary <= !rx_valid || rx_beat.last;
  end

  assign rx_sof = rx_valid && boundary;
  assign rx_accept = rx_sof || (rx_valid && in_frame);
  assign rx_continues = rx_valid && in_frame && !boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (rx_accept) in_frame <= !rx_beat.last;
  end

  // registered beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_sof   <= 1'b0;
    end else begin
      beat_valid <= rx_accept;
      beat_sof   <= rx_sof;
    end
  end

  always_ff @(posedge clk) begin
    beat <= rx_beat;
  end

  // assertions
`ifndef SYNTHESIS
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> rx_valid)
  else $error("MAC RX frame paused inside a frame");

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sof |-> beat_valid);

  a_continue_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rx_continues |-> rx_accept && !rx_sof);
`endif

endmodule
