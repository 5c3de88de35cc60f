// Header window and VLAN realignment.
// We build the 128-byte header window from a frame's first beat and the beat
// that follows it on MAC RX, zero-filled past TKEEP and past the frame's end.
// The VLAN tags are decoded from the window, and the bytes from the IP header
// on are shifted down so that the IP header starts at byte 0.
module wt_rx_realign #(
    parameter type layout_t = wt_rx_parser_pkg::wt_layout_t
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             first_valid,
    input  logic                                                             first_last,
    input  wt_rx_parser_pkg::beat_bytes_t                                    first_data,
    input  logic                          [wt_rx_parser_pkg::BEAT_BYTES-1:0] first_keep,
    input  logic                                                             next_valid,
    input  wt_rx_parser_pkg::beat_bytes_t                                    next_data,
    input  logic                          [wt_rx_parser_pkg::BEAT_BYTES-1:0] next_keep,
    output logic                                                             layout_valid,
    output layout_t                                                          layout
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned USED_FIRST = ETHERTYPE_POS;
  localparam int unsigned USED_LAST = WINDOW_BYTES - 1;

  logic [WINDOW_BYTES-1:0][7:0] window;
  logic [WINDOW_BYTES-1:0] window_valid;
  logic [2:0] tag_select;
  logic [BEAT_LEN_W-1:0] first_len;
  logic [BEAT_LEN_W-1:0] next_len;
  logic [1:0] vlan_count;
  logic [15:0] ethertype;
  logic [L3_OFFSET_W-1:0] l3_offset;
  l3_bytes_t l3;
  layout_t layout_next;

  function automatic logic [BEAT_LEN_W-1:0] keep_length(input logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_LEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (keep[i]) length = BEAT_LEN_W'(i + 1);
    end
    return length;
  endfunction

  function automatic logic [15:0] window_word(input logic [WINDOW_BYTES-1:0][7:0] bytes,
                                              input logic [WINDOW_BYTES-1:0] valid,
                                              input int unsigned position);
    return {
      valid[position] ? bytes[position] : 8'h00, valid[position+1] ? bytes[position+1] : 8'h00
    };
  endfunction

  // window bytes and their valid flags
  always_comb begin
    window = '0;
    window_valid = '0;
    for (int i = USED_FIRST; i <= USED_LAST; i++) begin
      if (i < BEAT_BYTES) begin
        window[i] = first_data[i];
        window_valid[i] = first_keep[i];
      end else begin
        window[i] = next_data[i-BEAT_BYTES];
        window_valid[i] = next_valid && next_keep[i-BEAT_BYTES];
      end
    end
  end

  assign first_len = keep_length(first_keep);
  assign next_len  = next_valid ? keep_length(next_keep) : '0;

  // VLAN tags
  always_comb begin
    logic outer_tag;
    logic inner_tag;
    outer_tag = (window_word(window, window_valid, ETHERTYPE_POS) == TPID_CTAG) ||
        (window_word(window, window_valid, ETHERTYPE_POS) == TPID_STAG);
    inner_tag = (window_word(window, window_valid, ETHERTYPE_POS + VLAN_TAG_BYTES) == TPID_CTAG) ||
        (window_word(window, window_valid, ETHERTYPE_POS + VLAN_TAG_BYTES) == TPID_STAG);
    if (!outer_tag) vlan_count = 2'd0;
    else if (!inner_tag) vlan_count = 2'd1;
    else vlan_count = 2'd2;
  end

  always_comb begin
    unique case (vlan_count)
      2'd1: ethertype = window_word(window, window_valid, ETHERTYPE_POS + VLAN_TAG_BYTES);
      2'd2: ethertype = window_word(window, window_valid, ETHERTYPE_POS + 2 * VLAN_TAG_BYTES);
      default: ethertype = window_word(window, window_valid, ETHERTYPE_POS);
    endcase
  end

  assign l3_offset  = L3_OFFSET_W'(ETH_HDR_BYTES) + L3_OFFSET_W'({vlan_count, 2'b00});

  // Shift to the IP header as a one-hot AND-OR per byte, with the TKEEP mask
  // folded into the selects, to keep the wide mux small.
  assign tag_select = {vlan_count == 2'd2, vlan_count == 2'd1, vlan_count == 2'd0};

  always_comb begin
    for (int i = 0; i < L3_BYTES; i++) begin
      l3[i] = '0;
      for (int t = 0; t <= MAX_VLAN_TAGS; t++) begin
        int unsigned position;
        position = ETH_HDR_BYTES + t * VLAN_TAG_BYTES + i;
        if (position < WINDOW_BYTES) begin
          l3[i] |= {8{tag_select[t] && window_valid[position]}} & window[position];
        end
      end
    end
  end

  always_comb begin
    layout_next.l3 = l3;
    layout_next.vlan_count = vlan_count;
    layout_next.eth_ip4 = (ethertype == ETHERTYPE_IPV4);
    layout_next.eth_ip6 = (ethertype == ETHERTYPE_IPV6);
    layout_next.l3_offset = l3_offset;
    layout_next.window_len = WINDOW_LEN_W'(first_len) + WINDOW_LEN_W'(next_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) layout_valid <= 1'b0;
    else layout_valid <= first_valid;
  end

  always_ff @(posedge clk) begin
    layout <= layout_next;
  end

  // assertions
`ifndef SYNTHESIS
  a_window_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_valid |-> layout.window_len <= WINDOW_LEN_W'(WINDOW_BYTES));

  a_short_first_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid && !first_last |-> first_keep == '1);

  a_next_only_after_open_first :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && next_valid |-> !first_last);
`endif

endmodule
