// IPv4 header and TCP checksum verification.
// Every accepted beat is summed as 16-bit words on the frame's own alignment,
// masked by the checksum range, and the sums are accumulated until TLAST. A
// frame that ends before its range end fails anyway, so TKEEP only has to
// tell that, and never masks bytes. The range comes registered with the first beat. An IPv4 header
// without options is summed once from the realigned window, and one with
// options is summed by the frame accumulator instead, because its TCP checksum
// is never checked.
module wt_rx_checksum #(
    parameter type beat_t   = wt_synp_pkg::wt_beat_t,
    parameter type status_t = wt_synp_pkg::wt_frame_status_t,
    parameter type range_t  = wt_rx_parser_pkg::wt_csum_range_t
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  wt_rx_parser_pkg::beat_bytes_t                                         rx_data,
    input  logic                                                                  beat_valid,
    input  logic                                                                  beat_sof,
    input  beat_t                                                                 beat,
    input  logic                                                                  layout_valid,
    input  wt_rx_parser_pkg::ip4_hdr_bytes_t                                      ip_header,
    input  logic                             [ wt_rx_parser_pkg::L3_OFFSET_W-1:0] l3_offset,
    input  logic                             [wt_rx_parser_pkg::WINDOW_LEN_W-1:0] window_len,
    input  logic                                                                  hdr_valid,
    input  logic                                                                  frame_ip4,
    input  logic                                                                  frame_tcp,
    input  logic                             [                              15:0] l4_length,
    output logic                                                                  status_valid,
    output status_t                                                               status
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned WORD_BYTES = 2;
  localparam int unsigned KEEP_INDEX_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_WORDS = BEAT_WORDS / GROUPS;
  localparam int unsigned GROUP_SUM_W = 16 + $clog2(GROUP_WORDS);
  localparam int unsigned BEAT_SUM_W = 16 + $clog2(BEAT_WORDS);
  localparam int unsigned FRAME_SUM_W = BEAT_SUM_W + 1;
  localparam int unsigned IP_WORDS = IP4_HDR_BYTES / WORD_BYTES;
  localparam int unsigned IP_GROUPS = 2;
  localparam int unsigned IP_GROUP_WORDS = IP_WORDS / IP_GROUPS;
  localparam int unsigned IP_GROUP_SUM_W = 16 + $clog2(IP_GROUP_WORDS);
  localparam int unsigned IP_SUM_W = IP_GROUP_SUM_W + 1;
  localparam int unsigned CONST_W = 17;
  localparam int unsigned START_LAST = ETH_HDR_BYTES + MAX_VLAN_TAGS * VLAN_TAG_BYTES + IP4_ADDR_POS;
  localparam logic [15:0] ONES = 16'hFFFF;

  function automatic logic [15:0] fold(input logic [23:0] sum);
    logic [16:0] partial;
    partial = 17'(sum[15:0]) + 17'(sum[23:16]);
    return partial[15:0] + 16'(partial[16]);
  endfunction

  // range of the frame starting on the live beat
  range_t range;

  wt_rx_csum_range #(
      .range_t(range_t)
  ) u_range (
      .clk    (clk),
      .rx_data(rx_data),
      .range  (range)
  );

  // byte mask and group sums
  logic [FRAME_POS_W-1:0] remaining;
  logic [FRAME_POS_W-1:0] beat_end;
  logic [BEAT_LEN_W-1:0] end_rel;
  logic [BEAT_LEN_W-1:0] start_rel;
  beat_bytes_t beat_bytes;
  logic [BEAT_BYTES-1:0] byte_mask;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic frame_short;

  assign beat_end = beat_sof ? range.stop : remaining;
  assign end_rel = (beat_end >= FRAME_POS_W'(BEAT_BYTES)) ? BEAT_LEN_W'(BEAT_BYTES) :
      BEAT_LEN_W'(beat_end);
  // The range starts in the first beat, at byte START_LAST at the latest, so
  // the start compares need only the beat offset width and only that far.
  assign start_rel = beat_sof ? BEAT_LEN_W'(range.start) : '0;
  assign beat_bytes = beat.data;
  // TKEEP is contiguous from byte 0, so the frame reaches the range end when
  // the byte before it is kept.
  assign frame_short = beat.last && ((beat_end > FRAME_POS_W'(BEAT_BYTES)) ||
      ((end_rel != '0) && !beat.keep[KEEP_INDEX_W'(end_rel-BEAT_LEN_W'(1))]));

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      byte_mask[i] = ((i > int'(START_LAST)) || (BEAT_LEN_W'(i) >= start_rel)) &&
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
          byte_mask[position] ? beat_bytes[position] : 8'h00,
          byte_mask[position+1] ? beat_bytes[position+1] : 8'h00
        });
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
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
    else grouped_valid <= beat_valid;
  end

  always_ff @(posedge clk) begin
    grouped_sof   <= beat_sof;
    grouped_last  <= beat.last;
    grouped_short <= frame_short;
    grouped_user  <= beat.user;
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
  logic ip_partial_window;
  logic [IP_SUM_W-1:0] ip_sum;
  logic ip_truncated;
  logic ip_window;
  logic info_valid;
  logic info_ip4;
  logic info_tcp;

  always_comb begin
    for (int g = 0; g < IP_GROUPS; g++) begin
      ip_group_sum[g] = '0;
      for (int w = 0; w < IP_GROUP_WORDS; w++) begin
        int unsigned word;
        word = g * IP_GROUP_WORDS + w;
        ip_group_sum[g] += IP_GROUP_SUM_W'({ip_header[2*word], ip_header[2*word+1]});
      end
    end
  end

  always_ff @(posedge clk) begin
    ip_partial_sum <= ip_group_sum;
    ip_partial_truncated <= (8'(l3_offset) + {2'b00, ip_header[0][3:0], 2'b00}) > window_len;
    ip_partial_window <= (ip_header[0][3:0] == IHL_MIN);
  end

  always_ff @(posedge clk) begin
    ip_sum <= IP_SUM_W'(ip_partial_sum[0]) + IP_SUM_W'(ip_partial_sum[1]);
    ip_truncated <= ip_partial_truncated;
    ip_window <= ip_partial_window;
    info_ip4 <= frame_ip4;
    info_tcp <= frame_tcp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) info_valid <= 1'b0;
    else info_valid <= hdr_valid;
  end

  // per-frame results, held until the frame's TLAST comes through
  logic hold_ip_checked;
  logic hold_ip_truncated;
  logic hold_ip_window;
  logic hold_ip_window_bad;
  logic hold_tcp_checked;

  always_ff @(posedge clk) begin
    if (info_valid) begin
      hold_ip_checked <= info_ip4;
      hold_ip_truncated <= ip_truncated;
      hold_ip_window <= ip_window;
      hold_ip_window_bad <= (fold(24'(ip_sum)) != ONES);
      hold_tcp_checked <= info_tcp;
    end
  end

  // Frame accumulator. A TCP frame starts from the pseudo-header length and
  // protocol, and an IPv4 header with options, which has no TCP check, from 0.
  // The header decode runs in step with the first beat's sum.
  logic frame_done;
  logic frame_truncated;
  logic frame_mac_error;
  logic [FRAME_SUM_W-1:0] frame_sum;
  logic [FRAME_SUM_W-1:0] frame_seed;
  logic [FRAME_SUM_W-1:0] frame_base;

  assign frame_seed = frame_tcp ? FRAME_SUM_W'(CONST_W'(l4_length) + CONST_W'(IP_PROTO_TCP)) : '0;
  assign frame_base = summed_sof ? frame_seed :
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

  // frame sum checked
  logic checked_valid;
  logic checked_bad;
  logic checked_truncated;
  logic checked_mac_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_valid <= 1'b0;
    else checked_valid <= frame_done;
  end

  always_ff @(posedge clk) begin
    checked_bad <= (fold(24'(frame_sum)) != ONES);
    checked_truncated <= frame_truncated;
    checked_mac_error <= frame_mac_error;
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_valid <= 1'b0;
    else status_valid <= checked_valid;
  end

  always_ff @(posedge clk) begin
    status <= '0;
    status.ip_checked <= hold_ip_checked;
    status.ip_bad <= hold_ip_checked &&
        (hold_ip_truncated || (hold_ip_window ? hold_ip_window_bad : checked_bad));
    status.tcp_checked <= hold_tcp_checked;
    status.tcp_bad <= hold_tcp_checked && (checked_truncated || checked_bad);
    status.mac_error <= checked_mac_error;
  end

  // assertions
`ifndef SYNTHESIS
  a_layout_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_sof |=> layout_valid);

  a_start_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_sof |-> range.start <= FRAME_POS_W'(START_LAST));

  a_header_with_first_sum :
  assert property (@(posedge clk) disable iff (!rst_n) summed_valid && summed_sof |-> hdr_valid);

  a_info_before_status :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_sof |-> ##3 info_valid);

  a_accumulator_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      summed_valid |-> frame_base < FRAME_SUM_W'(18'h20000));
`endif

endmodule
