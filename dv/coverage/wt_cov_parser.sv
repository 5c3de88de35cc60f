// Known TCP options that straddle the first beat boundary behind two VLAN tags
module wt_cov_parser #(
    parameter type hdr_t = wt_synp_pkg::wt_hdr_t,
    parameter type opt_t = wt_synp_pkg::wt_opt_t
) (
    input logic clk,
    input logic rst_n,
    input logic hdr_valid,
    input hdr_t hdr,
    input logic opt_valid,
    input opt_t opt
);

  import wt_synp_pkg::*;

  localparam int unsigned BEAT_BYTES = KEEP_W;
  localparam int unsigned MSS_BYTES = 4;
  localparam int unsigned WS_BYTES = 3;
  localparam int unsigned TS_BYTES = 10;

  typedef struct packed {
    logic usable;
    logic [1:0] vlan_count;
    logic [7:0] l4_offset;
  } frame_t;

  // header records wait here for the option record of the same frame
  frame_t waiting[$];
  frame_t frame;
  logic mss_straddles;
  logic ws_straddles;
  logic ts_straddles;

  // the offsets of the option record count from the start of the TCP header
  function automatic logic straddles(input logic [7:0] l4_offset, input logic [5:0] offset,
                                     input int unsigned length);
    int unsigned first;
    first = int'(l4_offset) + int'(offset);
    return (first < BEAT_BYTES) && (first + length > BEAT_BYTES);
  endfunction

  covergroup straddle_cg;
    mss_cp: coverpoint mss_straddles {bins straddles = {1'b1};}
    window_scale_cp: coverpoint ws_straddles {bins straddles = {1'b1};}
    timestamps_cp: coverpoint ts_straddles {bins straddles = {1'b1};}
  endgroup

  straddle_cg straddle_cov = new;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
    end else begin
      if (opt_valid && (waiting.size() != 0)) begin
        frame = waiting.pop_front();
        if (frame.usable && (frame.vlan_count == 2'd2) && !opt.malformed) begin
          mss_straddles = opt.mss_present && straddles(frame.l4_offset, opt.mss_offset, MSS_BYTES);
          ws_straddles  = opt.ws_present && straddles(frame.l4_offset, opt.ws_offset, WS_BYTES);
          ts_straddles  = opt.ts_present && straddles(frame.l4_offset, opt.ts_offset, TS_BYTES);
          straddle_cov.sample();
        end
      end
      if (hdr_valid) begin
        waiting.push_back('{usable: hdr.is_tcp && !hdr.malformed, vlan_count: hdr.vlan_count,
                          l4_offset: hdr.l4_offset});
      end
    end
  end

endmodule
