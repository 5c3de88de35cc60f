// IPv4 header and TCP checksum verification.
// Every accepted beat is summed as 16-bit words on the frame's own alignment,
// masked by TKEEP and by the TCP range, which runs from the pseudo-header
// addresses to the end of the IP datagram, and the sums are accumulated until
// TLAST. The IPv4 header is summed once per frame from the realigned window.
module wt_rx_checksum #(
    parameter type beat_t   = wt_synp_pkg::wt_beat_t,
    parameter type status_t = wt_synp_pkg::wt_frame_status_t,
    parameter type range_t  = wt_rx_parser_pkg::wt_csum_range_t
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic                                                                  beat_valid,
    input  logic                                                                  beat_sof,
    input  beat_t                                                                 beat,
    input  logic                                                                  layout_valid,
    input  wt_rx_parser_pkg::ip4_hdr_bytes_t                                      ip_header,
    input  logic                             [ wt_rx_parser_pkg::L3_OFFSET_W-1:0] l3_offset,
    input  logic                             [wt_rx_parser_pkg::WINDOW_LEN_W-1:0] window_len,
    input  range_t                                                                csum_range,
    input  logic                                                                  hdr_valid,
    input  logic                                                                  frame_ip4,
    input  logic                                                                  frame_tcp,
    input  logic                             [                              15:0] l4_length,
    output logic                                                                  status_valid,
    output status_t                                                               status
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned WORD_BYTES = 2;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_WORDS = BEAT_WORDS / GROUPS;
  localparam int unsigned GROUP_SUM_W = 16 + $clog2(GROUP_WORDS);
  localparam int unsigned BEAT_SUM_W = 16 + $clog2(BEAT_WORDS);
  localparam int unsigned FRAME_SUM_W = BEAT_SUM_W + 1;
  localparam int unsigned IP_WORDS = IP4_MAX_HDR_BYTES / WORD_BYTES;
  localparam int unsigned IP_GROUPS = 3;
  localparam int unsigned IP_GROUP_WORDS = IP_WORDS / IP_GROUPS;
  localparam int unsigned IP_GROUP_SUM_W = 16 + $clog2(IP_GROUP_WORDS);
  localparam int unsigned IP_SUM_W = IP_GROUP_SUM_W + 2;
  localparam int unsigned CONST_W = 17;
  localparam logic [15:0] ONES = 16'hFFFF;

  function automatic logic [15:0] fold(input logic [23:0] sum);
    logic [16:0] partial;
    partial = 17'(sum[15:0]) + 17'(sum[23:16]);
    return partial[15:0] + 16'(partial[16]);
  endfunction

  function automatic logic [BEAT_LEN_W-1:0] keep_length(input logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_LEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (keep[i]) length = BEAT_LEN_W'(i + 1);
    end
    return length;
  endfunction

  // beat delayed until the frame bounds are known
  logic delayed_valid;
  logic delayed_sof;
  beat_t delayed_beat;
  logic [FRAME_POS_W-1:0] remaining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_valid <= 1'b0;
      delayed_sof   <= 1'b0;
    end else begin
      delayed_valid <= beat_valid;
      delayed_sof   <= beat_valid && beat_sof;
    end
  end

  always_ff @(posedge clk) begin
    delayed_beat <= beat;
  end

  // byte mask and group sums
  logic [FRAME_POS_W-1:0] beat_end;
  logic [BEAT_LEN_W-1:0] end_rel;
  logic [BEAT_LEN_W-1:0] start_rel;
  beat_bytes_t delayed_bytes;
  logic [BEAT_BYTES-1:0] byte_mask;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic frame_short;

  assign beat_end = delayed_sof ? csum_range.stop : remaining;
  assign end_rel = (beat_end >= FRAME_POS_W'(BEAT_BYTES)) ? BEAT_LEN_W'(BEAT_BYTES) :
      BEAT_LEN_W'(beat_end);
  // The range starts at the pseudo-header addresses, always in the first beat,
  // so the start compares need only the beat offset width.
  assign start_rel = delayed_sof ? BEAT_LEN_W'(csum_range.start) : '0;
  assign delayed_bytes = delayed_beat.data;
  assign frame_short = delayed_beat.last && (beat_end > FRAME_POS_W'(keep_length(
      delayed_beat.keep
  )));

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      byte_mask[i] = delayed_beat.keep[i] && (BEAT_LEN_W'(i) >= start_rel) &&
          (BEAT_LEN_W'(i) < end_rel);
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int w = 0; w < GROUP_WORDS; w++) begin
        int unsigned position;
        position = WORD_BYTES * (g * GROUP_WORDS + w);
        group_sum[g] += GROUP_SUM_W'({
          byte_mask[position] ? delayed_bytes[position] : 8'h00,
          byte_mask[position+1] ? delayed_bytes[position+1] : 8'h00
        });
      end
    end
  end

  always_ff @(posedge clk) begin
    if (delayed_valid) begin
      remaining <= (beat_end > FRAME_POS_W'(BEAT_BYTES)) ? beat_end - FRAME_POS_W'(BEAT_BYTES) : '0;
    end
  end

  // group sums registered
  logic grouped_valid;
  logic grouped_sof;
  logic grouped_last;
  logic grouped_short;
  logic grouped_user;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] grouped_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grouped_valid <= 1'b0;
    else grouped_valid <= delayed_valid;
  end

  always_ff @(posedge clk) begin
    grouped_sof   <= delayed_sof;
    grouped_last  <= delayed_beat.last;
    grouped_short <= frame_short;
    grouped_user  <= delayed_beat.user;
    grouped_sum   <= group_sum;
  end

  // beat sum
  logic summed_valid;
  logic summed_sof;
  logic summed_last;
  logic summed_short;
  logic summed_user;
  logic [BEAT_SUM_W-1:0] beat_sum;
  logic [BEAT_SUM_W-1:0] beat_sum_next;

  always_comb begin
    beat_sum_next = '0;
    for (int g = 0; g < GROUPS; g++) beat_sum_next += BEAT_SUM_W'(grouped_sum[g]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) summed_valid <= 1'b0;
    else summed_valid <= grouped_valid;
  end

  always_ff @(posedge clk) begin
    summed_sof <= grouped_sof;
    summed_last <= grouped_last;
    summed_short <= grouped_short;
    summed_user <= grouped_user;
    beat_sum <= beat_sum_next;
  end

  // IPv4 header sum from the realigned window
  logic [IP_GROUPS-1:0][IP_GROUP_SUM_W-1:0] ip_group_sum;
  logic [IP_GROUPS-1:0][IP_GROUP_SUM_W-1:0] ip_partial_sum;
  logic ip_partial_truncated;
  logic [IP_SUM_W-1:0] ip_sum;
  logic [IP_SUM_W-1:0] ip_sum_next;
  logic ip_truncated;
  logic info_valid;
  logic info_ip4;
  logic info_tcp;
  logic [CONST_W-1:0] pseudo_const;

  always_comb begin
    logic [4:0] header_words;
    header_words = {ip_header[0][3:0], 1'b0};
    for (int g = 0; g < IP_GROUPS; g++) begin
      ip_group_sum[g] = '0;
      for (int w = 0; w < IP_GROUP_WORDS; w++) begin
        int unsigned word;
        word = g * IP_GROUP_WORDS + w;
        if (5'(word) < header_words) begin
          ip_group_sum[g] += IP_GROUP_SUM_W'({ip_header[2*word], ip_header[2*word+1]});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ip_partial_sum <= ip_group_sum;
    ip_partial_truncated <= (8'(l3_offset) + {2'b00, ip_header[0][3:0], 2'b00}) > window_len;
  end

  always_comb begin
    ip_sum_next = '0;
    for (int g = 0; g < IP_GROUPS; g++) ip_sum_next += IP_SUM_W'(ip_partial_sum[g]);
  end

  always_ff @(posedge clk) begin
    ip_sum <= ip_sum_next;
    ip_truncated <= ip_partial_truncated;
    info_ip4 <= frame_ip4;
    info_tcp <= frame_tcp;
    pseudo_const <= CONST_W'(l4_length) + CONST_W'(IP_PROTO_TCP);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) info_valid <= 1'b0;
    else info_valid <= hdr_valid;
  end

  // per-frame results, held until the frame's TLAST comes through
  logic hold_ip_checked;
  logic hold_ip_bad;
  logic hold_tcp_checked;

  always_ff @(posedge clk) begin
    if (info_valid) begin
      hold_ip_checked <= info_ip4;
      hold_ip_bad <= info_ip4 && (ip_truncated || (fold(24'(ip_sum)) != ONES));
      hold_tcp_checked <= info_tcp;
    end
  end

  // frame accumulator
  logic frame_done;
  logic frame_truncated;
  logic frame_mac_error;
  logic [FRAME_SUM_W-1:0] frame_sum;
  logic [FRAME_SUM_W-1:0] frame_base;

  assign frame_base = summed_sof ? FRAME_SUM_W'(pseudo_const) :
      FRAME_SUM_W'(frame_sum[15:0]) + FRAME_SUM_W'(frame_sum[FRAME_SUM_W-1:16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_done <= 1'b0;
    else frame_done <= summed_valid && summed_last;
  end

  always_ff @(posedge clk) begin
    if (summed_valid) begin
      frame_sum <= frame_base + FRAME_SUM_W'(beat_sum);
      frame_truncated <= summed_short;
      frame_mac_error <= summed_user;
    end
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_valid <= 1'b0;
    else status_valid <= frame_done;
  end

  always_ff @(posedge clk) begin
    status <= '0;
    status.ip_checked <= hold_ip_checked;
    status.ip_bad <= hold_ip_bad;
    status.tcp_checked <= hold_tcp_checked;
    status.tcp_bad <= hold_tcp_checked && (frame_truncated || (fold(24'(frame_sum)) != ONES));
    status.mac_error <= frame_mac_error;
  end

  // assertions
`ifndef SYNTHESIS
  a_layout_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) delayed_sof |-> layout_valid);

  a_start_in_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_sof |-> csum_range.start < FRAME_POS_W'(BEAT_BYTES));

  a_info_before_status :
  assert property (@(posedge clk) disable iff (!rst_n) delayed_sof |-> ##2 info_valid);

  a_accumulator_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      summed_valid |-> frame_base < FRAME_SUM_W'(18'h20000));
`endif

endmodule
