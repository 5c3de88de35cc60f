// SYN-ACK rewrite. We capture the first beat of each answered SYN together with a
// patch of the TCP header built from the request, and rewrite the two-beat window
// in place when the second beat (or the end of a one-beat frame) arrives. Field
// positions follow from the VLAN count and the IP version, so every byte picks its
// source from six fixed layouts. Checksums are summed in the window cycle, folded
// and inserted one cycle later as the frame is written to the queue.
module wt_synack_build #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type beat_t = wt_synp_pkg::wt_beat_t,
    parameter type req_t = wt_synp_pkg::wt_synack_req_t,
    parameter type cfg_t = wt_synp_pkg::wt_synack_cfg_t,
    localparam int unsigned ENTRY_W = $clog2(CFG.synack_queue_frames),
    localparam int unsigned LENGTH_W = 7
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_sof,
    input  beat_t                           in_beat,
    input  req_t                            in_req,
    input  cfg_t                            cfg,
    input  logic  [            ENTRY_W-1:0] in_entry,
    output logic                            write_valid,
    output logic  [            ENTRY_W-1:0] write_entry,
    output logic  [wt_synp_pkg::DATA_W-1:0] write_low,
    output logic  [wt_synp_pkg::DATA_W-1:0] write_high,
    output logic  [           LENGTH_W-1:0] write_length
);

  import wt_synp_pkg::*;

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned WINDOW_WORDS = WINDOW_BYTES / 2;
  localparam int unsigned TCP_MAX = 60;
  localparam int unsigned TCP_FIXED = 20;
  localparam int unsigned ETH_HEADER = 14;
  localparam int unsigned VLAN_TAG = 4;
  localparam int unsigned IP4_HEADER = 20;
  localparam int unsigned IP6_HEADER = 40;
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned SUM_W = 20;
  localparam int unsigned TOTAL_W = SUM_W + 1;
  localparam int unsigned IP_SUM_W = 19;
  localparam int unsigned SPLIT_WORD = 36;
  localparam int unsigned FIRST_WORD = 11;
  localparam logic [7:0] FLAGS_SYN_ACK = 8'h12;
  localparam logic [7:0] OPT_NOP = 8'h01;
  localparam logic [15:0] PROTO_TCP = 16'd6;

  typedef struct packed {
    logic en;
    logic [7:0] value;
  } patch_byte_t;

  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;

  function automatic int l3_offset(input int vlan);
    return ETH_HEADER + VLAN_TAG * vlan;
  endfunction

  function automatic int l4_offset(input int vlan, input logic ip6);
    return l3_offset(vlan) + (ip6 ? IP6_HEADER : IP4_HEADER);
  endfunction

  // header patch, relative to the TCP header
  patch_byte_t [TCP_MAX-1:0] patch;
  logic [5:0] tcp_length;
  logic [31:0] ack_number;

  assign tcp_length = {in_req.data_offset, 2'b00};
  assign ack_number = in_req.seq + 32'd1;

  always_comb begin
    for (int k = 0; k < TCP_MAX; k++) begin
      patch[k] = '{en: 1'b0, value: 8'h00};

      if (k >= 4 && k < 8) patch[k] = '{en: 1'b1, value: in_req.cookie[8*(7-k)+:8]};
      if (k >= 8 && k < 12) patch[k] = '{en: 1'b1, value: ack_number[8*(11-k)+:8]};
      if (k == 12) patch[k] = '{en: 1'b1, value: {in_req.data_offset, 4'b0000}};
      if (k == 13) patch[k] = '{en: 1'b1, value: FLAGS_SYN_ACK};
      if (k == 14) patch[k] = '{en: 1'b1, value: cfg.window[15:8]};
      if (k == 15) patch[k] = '{en: 1'b1, value: cfg.window[7:0]};
      if (k >= 16 && k < TCP_FIXED) patch[k] = '{en: 1'b1, value: 8'h00};

      if (k >= TCP_FIXED) begin
        if (in_req.opt.nop_mask[k-TCP_FIXED]) patch[k] = '{en: 1'b1, value: OPT_NOP};
        if (in_req.opt.mss_present && in_req.opt.mss_offset == 6'(k - 2))
          patch[k] = '{en: 1'b1, value: cfg.mss[15:8]};
        if (in_req.opt.mss_present && in_req.opt.mss_offset == 6'(k - 3))
          patch[k] = '{en: 1'b1, value: cfg.mss[7:0]};
        if (in_req.opt.ws_present && in_req.opt.ws_offset == 6'(k - 2))
          patch[k] = '{en: 1'b1, value: {4'b0000, cfg.ws_shift}};
        for (int t = 0; t < 4; t++) begin
          if (in_req.opt.ts_present && in_req.opt.ts_offset == 6'(k - 2 - t))
            patch[k] = '{en: 1'b1, value: cfg.tsval[8*(3-t)+:8]};
          if (in_req.opt.ts_present && in_req.opt.ts_offset == 6'(k - 6 - t))
            patch[k] = '{en: 1'b1, value: in_req.opt.tsval[8*(3-t)+:8]};
        end
        if (6'(k) >= tcp_length) patch[k] = '{en: 1'b1, value: 8'h00};
      end
    end
  end

  // capture of the first beat
  logic [DATA_W-1:0] first_q;
  patch_byte_t [TCP_MAX-1:0] patch_q;
  logic [1:0] vlan_q;
  logic ip6_q;
  logic [5:0] tcp_length_q;
  logic [7:0] ttl_q;
  logic [ENTRY_W-1:0] entry_q;
  logic single_q;
  logic pending_q;
  logic capture;

  assign capture = in_valid && in_sof;

  always_ff @(posedge clk) begin
    if (capture) begin
      first_q <= in_beat.data;
      patch_q <= patch;
      vlan_q <= in_req.vlan_count;
      ip6_q <= in_req.ip6;
      tcp_length_q <= tcp_length;
      ttl_q <= in_req.ip6 ? cfg.hop_limit : cfg.ttl;
      entry_q <= in_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      single_q <= capture && in_beat.last;
      if (capture) pending_q <= !in_beat.last;
      else if (in_valid) pending_q <= 1'b0;
    end
  end

  // window rewrite
  logic window_valid;
  window_t window;
  window_t rewritten;
  logic [15:0] ip4_total;
  logic [15:0] ip6_payload;
  logic [LENGTH_W-1:0] frame_length;

  assign window_valid = single_q || (pending_q && in_valid);
  assign window = {(pending_q ? in_beat.data : DATA_W'(0)), first_q};
  assign ip4_total = 16'(IP4_HEADER) + 16'(tcp_length_q);
  assign ip6_payload = 16'(tcp_length_q);

  function automatic logic [7:0] window_byte(input window_t bytes, input int position);
    if (position < 0 || position >= WINDOW_BYTES) return 8'h00;
    return bytes[position];
  endfunction

  function automatic patch_byte_t patch_byte(input patch_byte_t [TCP_MAX-1:0] bytes,
                                             input int position);
    if (position < 0 || position >= TCP_MAX) return '{en: 1'b0, value: 8'h00};
    return bytes[position];
  endfunction

  always_comb begin
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      rewritten[b] = window[b];

      // Ethernet addresses
      if (b < 6) rewritten[b] = window_byte(window, b + 6);
      else if (b < 12) rewritten[b] = window_byte(window, b - 6);

      for (int v = 0; v < 3; v++) begin
        if (int'(vlan_q) == v) begin
          // IP header
          if (!ip6_q) begin
            if (b == l3_offset(v) + 2) rewritten[b] = ip4_total[15:8];
            if (b == l3_offset(v) + 3) rewritten[b] = ip4_total[7:0];
            if (b == l3_offset(v) + 8) rewritten[b] = ttl_q;
            if (b >= l3_offset(v) + 12 && b < l3_offset(v) + 16)
              rewritten[b] = window_byte(window, b + 4);
            if (b >= l3_offset(v) + 16 && b < l3_offset(v) + 20)
              rewritten[b] = window_byte(window, b - 4);
          end else begin
            if (b == l3_offset(v) + 4) rewritten[b] = ip6_payload[15:8];
            if (b == l3_offset(v) + 5) rewritten[b] = ip6_payload[7:0];
            if (b == l3_offset(v) + 7) rewritten[b] = ttl_q;
            if (b >= l3_offset(v) + 8 && b < l3_offset(v) + 24)
              rewritten[b] = window_byte(window, b + 16);
            if (b >= l3_offset(v) + 24 && b < l3_offset(v) + 40)
              rewritten[b] = window_byte(window, b - 16);
          end

          // TCP header and options
          if (b >= l4_offset(v, ip6_q) && b < l4_offset(v, ip6_q) + 2)
            rewritten[b] = window_byte(window, b + 2);
          if (b >= l4_offset(v, ip6_q) + 2 && b < l4_offset(v, ip6_q) + 4)
            rewritten[b] = window_byte(window, b - 2);
          if (patch_byte(patch_q, b - l4_offset(v, ip6_q)).en)
            rewritten[b] = patch_byte(patch_q, b - l4_offset(v, ip6_q)).value;
          if (b >= l4_offset(v, ip6_q) + TCP_MAX) rewritten[b] = 8'h00;
        end
      end
    end
  end

  always_comb begin
    frame_length = LENGTH_W'(l4_offset(int'(vlan_q), ip6_q)) + LENGTH_W'(tcp_length_q);
    if (frame_length < LENGTH_W'(MIN_FRAME)) frame_length = LENGTH_W'(MIN_FRAME);
  end

  // TCP checksum sums
  // The SYN-ACK has no payload, so we sum the rewritten header and the
  // pseudo-header directly instead of adjusting the received checksum. The
  // addresses sit right below the TCP header in both IP versions, which makes
  // the summed range one run of words from the source address up.
  logic [SUM_W-1:0] sum_low;
  logic [SUM_W-1:0] sum_high;
  int sum_start;

  always_comb begin
    sum_start = l3_offset(int'(vlan_q)) + (ip6_q ? 8 : 12);
    sum_low   = SUM_W'(PROTO_TCP) + SUM_W'(tcp_length_q);
    sum_high  = '0;
    for (int k = FIRST_WORD; k < WINDOW_WORDS; k++) begin
      if (2 * k >= sum_start) begin
        if (k < SPLIT_WORD) sum_low = sum_low + SUM_W'({rewritten[2*k], rewritten[2*k+1]});
        else sum_high = sum_high + SUM_W'({rewritten[2*k], rewritten[2*k+1]});
      end
    end
  end

  // IPv4 header checksum, RFC 1624 eqn. 3
  // We adjust the received checksum for the new TTL and total length. A wrong
  // received checksum gets the SYN-ACK discarded, so the result is only used
  // when its starting point is right.
  logic [IP_SUM_W-1:0] ip_sum;

  always_comb begin
    logic [15:0] old_checksum;
    logic [15:0] old_ttl_word;
    logic [15:0] new_ttl_word;
    logic [15:0] old_total;
    int l3;
    l3 = l3_offset(int'(vlan_q));
    old_checksum = {window_byte(window, l3 + 10), window_byte(window, l3 + 11)};
    old_ttl_word = {window_byte(window, l3 + 8), window_byte(window, l3 + 9)};
    new_ttl_word = {ttl_q, window_byte(window, l3 + 9)};
    old_total = {window_byte(window, l3 + 2), window_byte(window, l3 + 3)};
    old_checksum = ~old_checksum;
    old_ttl_word = ~old_ttl_word;
    old_total = ~old_total;
    ip_sum = IP_SUM_W'(old_checksum) + IP_SUM_W'(old_ttl_word) + IP_SUM_W'(new_ttl_word) +
        IP_SUM_W'(old_total) + IP_SUM_W'(ip4_total);
  end

  // stage 1 registers
  logic s1_valid_q;
  window_t s1_bytes_q;
  logic [SUM_W-1:0] s1_sum_low_q;
  logic [SUM_W-1:0] s1_sum_high_q;
  logic [IP_SUM_W-1:0] s1_ip_sum_q;
  logic [1:0] s1_vlan_q;
  logic s1_ip6_q;
  logic [LENGTH_W-1:0] s1_length_q;
  logic [ENTRY_W-1:0] s1_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= window_valid;
  end

  always_ff @(posedge clk) begin
    if (window_valid) begin
      s1_bytes_q <= rewritten;
      s1_sum_low_q <= sum_low;
      s1_sum_high_q <= sum_high;
      s1_ip_sum_q <= ip_sum;
      s1_vlan_q <= vlan_q;
      s1_ip6_q <= ip6_q;
      s1_length_q <= frame_length;
      s1_entry_q <= entry_q;
    end
  end

  // fold and insert checksums
  // Both end-around results are formed side by side to keep one adder off
  // the path into the queue RAM.
  function automatic logic [15:0] fold(input logic [TOTAL_W-1:0] sum);
    logic [16:0] low;
    logic [15:0] low_plus;
    low = 17'(sum[15:0]) + 17'(sum[TOTAL_W-1:16]);
    low_plus = low[15:0] + 16'd1;
    return low[16] ? low_plus : low[15:0];
  endfunction

  logic [15:0] tcp_checksum;
  logic [15:0] ip_checksum;
  window_t final_bytes;

  assign tcp_checksum = ~fold(TOTAL_W'(s1_sum_low_q) + TOTAL_W'(s1_sum_high_q));
  assign ip_checksum  = ~fold(TOTAL_W'(s1_ip_sum_q));

  always_comb begin
    final_bytes = s1_bytes_q;
    for (int v = 0; v < 3; v++) begin
      if (int'(s1_vlan_q) == v) begin
        if (!s1_ip6_q) begin
          final_bytes[l3_offset(v)+10] = ip_checksum[15:8];
          final_bytes[l3_offset(v)+11] = ip_checksum[7:0];
          final_bytes[l4_offset(v, 1'b0)+16] = tcp_checksum[15:8];
          final_bytes[l4_offset(v, 1'b0)+17] = tcp_checksum[7:0];
        end else begin
          final_bytes[l4_offset(v, 1'b1)+16] = tcp_checksum[15:8];
          final_bytes[l4_offset(v, 1'b1)+17] = tcp_checksum[7:0];
        end
      end
    end
  end

  assign write_valid  = s1_valid_q;
  assign write_entry  = s1_entry_q;
  assign write_low    = final_bytes[BEAT_BYTES-1:0];
  assign write_high   = final_bytes[WINDOW_BYTES-1:BEAT_BYTES];
  assign write_length = s1_length_q;

  // The window already holds these values, and the VLAN count and IP version
  // give the offsets.
  logic unused_request;
  assign unused_request = ^{in_req.l3_offset, in_req.l4_length, in_req.opt.malformed,
                            in_req.opt.mss, in_req.opt.ws_shift, in_req.opt.sackp_present,
                            in_req.opt.tsecr, in_beat.keep, in_beat.user};

  // assertions
  a_no_sof_pending :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !pending_q);
  a_l4_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture |-> in_req.vlan_count <= 2'd2 &&
      int'(in_req.l4_offset) == l4_offset(
      int'(in_req.vlan_count), in_req.ip6
  ));
  a_header_size :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> in_req.data_offset >= 4'd5);
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      single_q |-> !(pending_q && in_valid && !in_sof));

endmodule
