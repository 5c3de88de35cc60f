// IP and TCP header decode.
// The realign step has already removed the VLAN tags, so here we classify the
// IP header, take the TCP header from behind it and pull out the flow fields,
// exceptions and header checks. IPv4 exceptions read their ports and flags at
// the true TCP offset, which the IHL gives, and IPv6 exceptions take them from
// the extension header walk. The header record is registered, while the
// option bytes leave in the layout cycle.
module wt_rx_header #(
    parameter type hdr_t = wt_synp_pkg::wt_hdr_t,
    parameter type layout_t = wt_rx_parser_pkg::wt_layout_t
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           layout_valid,
    input  layout_t                                                        layout,
    output logic                                                           hdr_valid,
    output hdr_t                                                           hdr,
    output logic                                                           frame_ip4,
    output logic                                                           frame_tcp,
    output logic                         [                           15:0] l4_length,
    output wt_rx_parser_pkg::opt_bytes_t                                   opt_bytes,
    output logic                         [wt_rx_parser_pkg::OPT_POS_W-1:0] opt_len
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned IHL_CASES = 16;

  l3_bytes_t l3;
  logic [3:0] version;
  logic [3:0] ihl;
  logic [15:0] ip4_total_len;
  logic more_fragments;
  logic [FRAGMENT_OFFSET_W-1:0] fragment_offset;
  logic [7:0] ip4_protocol;
  logic [15:0] ip6_payload_len;
  logic [7:0] ip6_next_header;
  logic ip4;
  logic ip6;
  logic tcp4;
  logic tcp6;
  logic fragment;
  logic ip4_options;
  logic ip4_first_fragment;
  logic ip4_short_payload;
  logic ip4_possible_syn;
  logic ip6_walked;
  logic is_tcp;
  logic [TCP_MAX_HDR_BYTES-1:0][7:0] tcp;
  logic [4:0][7:0] true_offset_bytes;
  logic [5:0] ihl_bytes;
  logic [3:0] data_offset;
  logic [5:0] tcp_hdr_len;
  logic [16:0] l4_length_ext;
  logic [L4_OFFSET_W-1:0] l4_offset;
  logic header_past_frame;
  logic header_past_ip;
  hdr_t decoded;
  wt_ip6_walk_t walk;

  function automatic logic [15:0] l3_word(input l3_bytes_t bytes, input int unsigned position);
    return {bytes[position], bytes[position+1]};
  endfunction

  function automatic logic [127:0] l3_address(input l3_bytes_t bytes, input int unsigned position,
                                              input logic ip6_address);
    logic [127:0] address;
    address = {
      80'h0, 16'hFFFF, bytes[position], bytes[position+1], bytes[position+2], bytes[position+3]
    };
    if (ip6_address) begin
      for (int i = 0; i < 16; i++) address[127-8*i-:8] = bytes[position+i];
    end
    return address;
  endfunction

  // IP header fields
  assign l3 = layout.l3;
  assign version = l3[0][7:4];
  assign ihl = l3[0][3:0];
  assign ip4_total_len = l3_word(l3, 2);
  assign more_fragments = l3[6][5];
  assign fragment_offset = {l3[6][4:0], l3[7]};
  assign ip4_protocol = l3[9];
  assign ip6_payload_len = l3_word(l3, 4);
  assign ip6_next_header = l3[6];
  assign ihl_bytes = {ihl, 2'b00};

  // classification
  assign ip4 = layout.eth_ip4 && (version == 4'd4) && (ihl >= IHL_MIN);
  assign ip6 = layout.eth_ip6 && (version == 4'd6);
  assign tcp4 = ip4 && (ip4_protocol == IP_PROTO_TCP);
  assign tcp6 = ip6 && (ip6_next_header == IP_PROTO_TCP);
  assign fragment = more_fragments || (fragment_offset != '0);
  assign ip4_options = (ihl != IHL_MIN);
  assign ip6_walked = ip6 && !tcp6;
  assign is_tcp = (tcp4 && !fragment && !ip4_options) || tcp6;
  assign ip4_first_fragment = more_fragments && (fragment_offset == '0);

  // TCP header behind the IP header
  always_comb begin
    for (int i = 0; i < TCP_MAX_HDR_BYTES; i++) begin
      tcp[i] = ip6 ? l3[IP6_HDR_BYTES+i] : l3[IP4_HDR_BYTES+i];
    end
  end

  // ports and flags at the true offset of an IPv4 header with options
  always_comb begin
    true_offset_bytes = '0;
    for (int n = int'(IHL_MIN); n < IHL_CASES; n++) begin
      if (ihl == 4'(n)) begin
        for (int i = 0; i < 4; i++) true_offset_bytes[i] = l3[4*n+i];
        true_offset_bytes[4] = l3[4*n+TCP_FLAGS_POS];
      end
    end
  end

  assign data_offset = tcp[12][7:4];
  assign tcp_hdr_len = {data_offset, 2'b00};
  assign l4_offset = L4_OFFSET_W'(layout.l3_offset) + (ip6 ? L4_OFFSET_W'(IP6_HDR_BYTES) :
      L4_OFFSET_W'(ihl_bytes));
  assign l4_length_ext = ip6 ? {1'b0, ip6_payload_len} : {1'b0, ip4_total_len} - 17'(ihl_bytes);

  // header checks
  assign header_past_frame = (9'(l4_offset) + 9'(tcp_hdr_len)) > 9'(layout.window_len);
  assign header_past_ip = l4_length_ext[16] || (l4_length_ext[15:0] < 16'(tcp_hdr_len));

  // IPv4 possibly a SYN
  assign ip4_short_payload = l4_length_ext[16] || (l4_length_ext[15:0] < 16'(TCP_HDR_BYTES));
  assign ip4_possible_syn = tcp4 && (
      ((fragment || ip4_options) && (fragment_offset == '0) &&
          true_offset_bytes[4][wt_synp_pkg::TCP_SYN]) ||
      (ip4_first_fragment && ip4_short_payload) ||
      (fragment_offset == FLAGS_FRAGMENT_OFFSET));

  always_comb begin
    decoded = '0;
    decoded.ip6 = ip6;
    decoded.is_tcp = is_tcp;
    decoded.ports_valid = tcp6 || (tcp4 && (fragment_offset == '0));
    decoded.vlan_count = layout.vlan_count;
    decoded.l3_offset = layout.l3_offset;
    decoded.l4_offset = l4_offset;
    decoded.src_addr = ip6 ? l3_address(l3, IP6_ADDR_POS, 1'b1) :
        l3_address(l3, IP4_ADDR_POS, 1'b0);
    decoded.dst_addr = ip6 ? l3_address(l3, IP6_ADDR_POS + 16, 1'b1) :
        l3_address(l3, IP4_ADDR_POS + 4, 1'b0);
    decoded.src_port = ip6 ? {tcp[0], tcp[1]} : {true_offset_bytes[0], true_offset_bytes[1]};
    decoded.dst_port = ip6 ? {tcp[2], tcp[3]} : {true_offset_bytes[2], true_offset_bytes[3]};
    decoded.seq = {tcp[4], tcp[5], tcp[6], tcp[7]};
    decoded.ack = {tcp[8], tcp[9], tcp[10], tcp[11]};
    decoded.tcp_flags = ip6 ? tcp[TCP_FLAGS_POS] : true_offset_bytes[4];
    decoded.data_offset = data_offset;
    decoded.l4_length = l4_length_ext[15:0];
    decoded.exc_fragment = tcp4 && fragment;
    decoded.exc_ip4_options = tcp4 && ip4_options;
    decoded.possible_syn = ip4_possible_syn;
    decoded.malformed = is_tcp &&
        ((data_offset < DATA_OFFSET_MIN) || header_past_frame || header_past_ip);

    // walk outcome for IPv6 frames that are not plain TCP
    if (ip6_walked) begin
      decoded.exc_ip6_ext = walk.exception;
      decoded.exc_fragment = walk.exception && walk.fragment;
      decoded.possible_syn = walk.possible_syn;
      decoded.ports_valid = walk.found;
      decoded.src_port = walk.src_port;
      decoded.dst_port = walk.dst_port;
      decoded.tcp_flags = walk.tcp_flags;
    end
  end

  // option bytes
  assign opt_bytes = tcp[TCP_HDR_BYTES+:OPT_BYTES];
  assign opt_len = (is_tcp && (data_offset > DATA_OFFSET_MIN)) ? tcp_hdr_len - 6'(TCP_HDR_BYTES) :
      '0;

  // IPv6 extension headers
  wt_rx_ip6_walk #(
      .layout_t(layout_t),
      .walk_t  (wt_ip6_walk_t)
  ) u_ip6_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .layout_valid(layout_valid),
      .layout      (layout),
      .walk        (walk)
  );

  // registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_valid <= 1'b0;
    else hdr_valid <= layout_valid;
  end

  always_ff @(posedge clk) begin
    hdr <= decoded;
    frame_ip4 <= ip4;
    frame_tcp <= is_tcp;
    l4_length <= l4_length_ext[15:0];
  end

  // assertions
`ifndef SYNTHESIS
  a_tcp_is_ip :
  assert property (@(posedge clk) disable iff (!rst_n) layout_valid && is_tcp |-> ip4 || ip6);

  a_tcp_no_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid && hdr.is_tcp |-> !(hdr.exc_fragment || hdr.exc_ip4_options || hdr.exc_ip6_ext));

  a_six_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid && hdr.is_tcp |-> hdr.l4_offset inside {8'd34, 8'd38, 8'd42, 8'd54, 8'd58, 8'd62});


  a_option_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_valid |-> opt_len <= OPT_POS_W'(OPT_BYTES));
`endif

endmodule
