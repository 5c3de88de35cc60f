// IPv6 extension header walk.
// We follow at most two hop-by-hop, routing, destination options or fragment
// headers behind the IPv6 header and read the TCP ports and flags where the
// walk ends, or stop at a later fragment. Every one of these headers is a
// multiple of 8 bytes long, so the second header and the TCP header can start
// at only a few positions, and small byte muxes over those positions replace a
// realignment. A field that lies past the window fails the walk unless the
// outcome does not depend on it. The result is combinational, for the header
// decode to register.
module wt_rx_ip6_walk #(
    parameter type layout_t = wt_rx_parser_pkg::wt_layout_t,
    parameter type walk_t   = wt_rx_parser_pkg::wt_ip6_walk_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    layout_valid,
    input  layout_t layout,
    output walk_t   walk
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned FIRST_POS = IP6_HDR_BYTES;
  localparam int unsigned UNITS_W = EXT_UNITS_W + 1;
  localparam int unsigned FRAGMENT_OFFSET_POS = 2;
  localparam int unsigned PAYLOAD_LEN_POS = 4;

  l3_bytes_t l3;
  wt_nh_class_e first_class;
  wt_nh_class_e second_class;
  wt_nh_class_e third_class;
  logic [7:0] first_next;
  logic first_later;
  logic first_flags_fragment;
  logic first_more;
  logic [UNITS_W-1:0] first_units;
  logic [EXT_CASES:1] second_at;
  logic second_readable;
  logic second_offset_readable;
  logic [7:0] second_next;
  logic [7:0] second_len;
  logic second_later;
  logic second_flags_fragment;
  logic second_more;
  logic [UNITS_W-1:0] second_units;
  logic reach_tcp;
  logic failed;
  logic [UNITS_W-1:0] tcp_units;
  logic [TCP_CASES:1] tcp_at;
  logic [3:0][7:0] tcp_ports;
  logic [7:0] tcp_flags;
  logic [15:0] payload_len;
  logic more_fragments;
  logic tcp_short;

  function automatic logic [FRAGMENT_OFFSET_W-1:0] fragment_offset(input l3_bytes_t bytes,
                                                                   input int unsigned position);
    return {bytes[position+FRAGMENT_OFFSET_POS], bytes[position+FRAGMENT_OFFSET_POS+1][7:3]};
  endfunction

  function automatic logic fragment_more(input l3_bytes_t bytes, input int unsigned position);
    return bytes[position+FRAGMENT_OFFSET_POS+1][0];
  endfunction

  // A position counts only if it lies inside the 128-byte window.
  function automatic logic in_window(input logic [L3_OFFSET_W-1:0] l3_offset,
                                     input logic [7:0] position);
    return (8'(l3_offset) + position) < 8'(WINDOW_BYTES);
  endfunction

  // The walk reads a few bytes of the window only.
  logic unused_layout;
  assign unused_layout = ^layout;
  assign l3 = layout.l3;

  // first extension header, always inside the window
  assign first_class = nh_class(l3[6]);
  assign first_next = l3[FIRST_POS];
  assign second_class = nh_class(first_next);
  assign first_later = (first_class == NH_FRAGMENT) && (fragment_offset(l3, FIRST_POS) != '0);
  assign first_flags_fragment = (fragment_offset(l3, FIRST_POS) == FLAGS_FRAGMENT_OFFSET);
  assign first_more = (first_class == NH_FRAGMENT) && fragment_more(l3, FIRST_POS);
  assign first_units = (first_class == NH_FRAGMENT) ? UNITS_W'(1) : UNITS_W'(l3[FIRST_POS+1]) +
      UNITS_W'(1);

  // second extension header
  always_comb begin
    second_next = '0;
    second_len = '0;
    second_later = 1'b0;
    second_flags_fragment = 1'b0;
    second_more = 1'b0;
    second_offset_readable = 1'b0;
    for (int c = 1; c <= int'(EXT_CASES); c++) begin
      int unsigned position;
      logic offset_inside;
      logic [FRAGMENT_OFFSET_W-1:0] offset;
      position = FIRST_POS + EXT_UNIT * c;
      offset_inside = 1'b0;
      offset = '0;
      second_at[c] = (first_units == UNITS_W'(c)) && in_window(layout.l3_offset, 8'(position));
      second_next |= {8{second_at[c]}} & l3[position];
      if (position + 1 < L3_BYTES) second_len |= {8{second_at[c]}} & l3[position+1];
      if (position + FRAGMENT_OFFSET_POS + 1 < L3_BYTES) begin
        offset_inside = in_window(layout.l3_offset, 8'(position + FRAGMENT_OFFSET_POS + 1));
        second_offset_readable |= second_at[c] && offset_inside;
        offset = fragment_offset(l3, position);
        second_later |= second_at[c] && offset_inside && (offset != '0);
        second_flags_fragment |= second_at[c] && (offset == FLAGS_FRAGMENT_OFFSET);
        second_more |= second_at[c] && offset_inside && fragment_more(l3, position);
      end
    end
  end

  assign second_readable = (second_at != '0);
  assign third_class = nh_class(second_next);
  assign second_units = (second_class == NH_FRAGMENT) ? UNITS_W'(1) : UNITS_W'(second_len) +
      UNITS_W'(1);

  // TCP ports and flags where the walk ends, and whether a first fragment
  // holds less than the fixed TCP header
  assign tcp_units = (second_class == NH_TCP) ? first_units : first_units + second_units;
  assign payload_len = {l3[PAYLOAD_LEN_POS], l3[PAYLOAD_LEN_POS+1]};
  assign more_fragments = first_more || ((second_class == NH_FRAGMENT) && second_more);

  always_comb begin
    tcp_ports = '0;
    tcp_flags = '0;
    tcp_short = 1'b0;
    for (int m = 1; m <= int'(TCP_CASES); m++) begin
      int unsigned position;
      position = FIRST_POS + EXT_UNIT * m;
      tcp_at[m] = (tcp_units == UNITS_W'(m)) &&
          in_window(layout.l3_offset, 8'(position + TCP_FLAGS_POS));
      for (int b = 0; b < 4; b++) tcp_ports[b] |= {8{tcp_at[m]}} & l3[position+b];
      tcp_flags |= {8{tcp_at[m]}} & l3[position+TCP_FLAGS_POS];
      tcp_short |= tcp_at[m] && (payload_len < 16'(EXT_UNIT * m + TCP_HDR_BYTES));
    end
  end

  // walk outcome
  always_comb begin
    walk = '0;
    reach_tcp = 1'b0;
    failed = 1'b0;
    unique case (first_class)
      NH_STOP: failed = 1'b1;
      NH_EXT, NH_FRAGMENT: begin
        walk.fragment = (first_class == NH_FRAGMENT);
        if (first_later) begin
          walk.exception = (second_class != NH_OTHER);
          walk.possible_syn = (second_class != NH_OTHER) &&
              ((second_class != NH_TCP) || first_flags_fragment);
        end else begin
          unique case (second_class)
            NH_TCP:  reach_tcp = 1'b1;
            NH_STOP: failed = 1'b1;
            NH_EXT, NH_FRAGMENT: begin
              if (!second_readable) begin
                failed = 1'b1;
              end else if ((second_class == NH_FRAGMENT) && !second_offset_readable) begin
                // later or first fragment unknown, which matters unless the
                // next header is neither TCP nor one that continues the walk
                walk.fragment = 1'b1;
                failed = (third_class != NH_OTHER);
              end else begin
                walk.fragment |= (second_class == NH_FRAGMENT);
                if ((second_class == NH_FRAGMENT) && second_later) begin
                  walk.exception = (third_class != NH_OTHER);
                  walk.possible_syn = (third_class != NH_OTHER) &&
                      ((third_class != NH_TCP) || second_flags_fragment);
                end else begin
                  unique case (third_class)
                    NH_TCP:   reach_tcp = 1'b1;
                    NH_OTHER: ;
                    default:  failed = 1'b1;
                  endcase
                end
              end
            end
            default: ;
          endcase
        end
      end
      default: ;
    endcase

    if (reach_tcp) begin
      walk.found = (tcp_at != '0);
      failed = (tcp_at == '0);
    end
    if (walk.found) begin
      walk.src_port  = {tcp_ports[0], tcp_ports[1]};
      walk.dst_port  = {tcp_ports[2], tcp_ports[3]};
      walk.tcp_flags = tcp_flags;
    end
    walk.exception |= failed || walk.found;
    walk.possible_syn |= failed ||
        (walk.found && (tcp_flags[wt_synp_pkg::TCP_SYN] || (more_fragments && tcp_short)));
  end

  // assertions
`ifndef SYNTHESIS
  a_one_second_header :
  assert property (@(posedge clk) disable iff (!rst_n) layout_valid |-> $onehot0(second_at));

  a_one_tcp_offset :
  assert property (@(posedge clk) disable iff (!rst_n) layout_valid |-> $onehot0(tcp_at));

  a_found_or_failed :
  assert property (@(posedge clk) disable iff (!rst_n) layout_valid |-> !(walk.found && failed));

  a_outcome_is_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_valid && (walk.found || failed) |-> walk.exception);

  a_possible_syn_is_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_valid && walk.possible_syn |-> walk.exception);
`endif

endmodule
