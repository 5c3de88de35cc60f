// Checksum range of a frame, from its first beat as it arrives on MAC RX.
// The range runs from the TCP pseudo-header addresses to the end of the IP
// datagram, or covers the IPv4 header alone when it carries options, since the
// TCP checksum of such a frame is never checked. We work on the live beat and
// register the range with the beat, so that the checksum unit can mask and sum
// the first beat without holding it for a cycle. Every field read here lies in
// the first 32 bytes.
module wt_rx_csum_range #(
    parameter type range_t = wt_rx_parser_pkg::wt_csum_range_t
) (
    input  logic                          clk,
    input  wt_rx_parser_pkg::beat_bytes_t rx_data,
    output range_t                        range
);

  import wt_rx_parser_pkg::*;

  logic [1:0] vlan_count;
  logic [L3_OFFSET_W-1:0] l3_offset;
  logic [15:0] ethertype;
  logic [3:0] ihl;
  logic [15:0] ip4_total_len;
  logic [15:0] ip6_payload_len;
  logic ip6;
  logic ip4_options;
  logic [FRAME_POS_W-1:0] ip_length;
  range_t range_next;

  function automatic logic [15:0] beat_word(input beat_bytes_t bytes, input int unsigned position);
    return {bytes[position], bytes[position+1]};
  endfunction

  function automatic logic is_tag(input logic [15:0] tpid);
    return (tpid == TPID_CTAG) || (tpid == TPID_STAG);
  endfunction

  // VLAN tags
  always_comb begin
    if (!is_tag(beat_word(rx_data, ETHERTYPE_POS))) vlan_count = 2'd0;
    else if (!is_tag(beat_word(rx_data, ETHERTYPE_POS + VLAN_TAG_BYTES))) vlan_count = 2'd1;
    else vlan_count = 2'd2;
  end

  assign l3_offset = L3_OFFSET_W'(ETH_HDR_BYTES) + L3_OFFSET_W'({vlan_count, 2'b00});

  // IP header fields for each tag count
  always_comb begin
    ethertype = '0;
    ihl = '0;
    ip4_total_len = '0;
    ip6_payload_len = '0;
    for (int t = 0; t <= int'(MAX_VLAN_TAGS); t++) begin
      int unsigned l3;
      l3 = ETH_HDR_BYTES + t * VLAN_TAG_BYTES;
      if (vlan_count == 2'(t)) begin
        ethertype = beat_word(rx_data, l3 - 2);
        ihl = rx_data[l3][3:0];
        ip4_total_len = beat_word(rx_data, l3 + 2);
        ip6_payload_len = beat_word(rx_data, l3 + 4);
      end
    end
  end

  assign ip6 = (ethertype == ETHERTYPE_IPV6);
  assign ip4_options = (ethertype == ETHERTYPE_IPV4) && (ihl > IHL_MIN);
  assign ip_length = ip6 ? FRAME_POS_W'(ip6_payload_len) + FRAME_POS_W'(IP6_HDR_BYTES) :
      ip4_options ? FRAME_POS_W'({ihl, 2'b00}) : FRAME_POS_W'(ip4_total_len);

  always_comb begin
    if (ip4_options) range_next.start = FRAME_POS_W'(l3_offset);
    else
      range_next.start = FRAME_POS_W'(l3_offset) + FRAME_POS_W'(ip6 ? IP6_ADDR_POS : IP4_ADDR_POS);
    range_next.stop = FRAME_POS_W'(l3_offset) + ip_length;
  end

  always_ff @(posedge clk) begin
    range <= range_next;
  end

  // assertions
`ifndef SYNTHESIS
  a_start_in_first_beat :
  assert property (@(posedge clk) range_next.start < FRAME_POS_W'(BEAT_BYTES));
`endif

endmodule
