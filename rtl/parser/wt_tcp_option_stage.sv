// One step of the TCP option start chain.
// Each stage owns OPT_STEP option byte positions. The pointer to the next
// option start arrives from the stage before, and every owned position that
// it reaches is a start, whose pre-decoded length moves the pointer on. Known
// options are recorded at their first start, and the next group's positions
// are decoded here so that the following stage only has to walk them.
module wt_tcp_option_stage #(
    parameter int unsigned FIRST = 0,
    parameter type opt_t = wt_synp_pkg::wt_opt_t
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              in_valid,
    input  wt_rx_parser_pkg::opt_bytes_t                                      in_bytes,
    input  logic                            [wt_rx_parser_pkg::OPT_POS_W-1:0] in_len,
    input  wt_rx_parser_pkg::wt_opt_group_t                                   in_group,
    input  logic                                                              in_active,
    input  logic                            [wt_rx_parser_pkg::OPT_POS_W-1:0] in_ptr,
    input  logic                                                              in_unknown,
    input  opt_t                                                              in_opt,
    output logic                                                              out_valid,
    output wt_rx_parser_pkg::opt_bytes_t                                      out_bytes,
    output logic                            [wt_rx_parser_pkg::OPT_POS_W-1:0] out_len,
    output wt_rx_parser_pkg::wt_opt_group_t                                   out_group,
    output logic                                                              out_active,
    output logic                            [wt_rx_parser_pkg::OPT_POS_W-1:0] out_ptr,
    output logic                                                              out_unknown,
    output opt_t                                                              out_opt
);

  import wt_rx_parser_pkg::*;

  localparam int unsigned NEXT_FIRST = FIRST + OPT_STEP;

  logic active;
  logic [OPT_POS_W-1:0] ptr;
  logic unknown;
  opt_t opt;
  opt_bytes_t kept_bytes;
  wt_opt_group_t next_group;

  function automatic logic [5:0] tcp_offset(input int unsigned position);
    return 6'(TCP_HDR_BYTES + position);
  endfunction

  // walk the owned positions
  always_comb begin
    active = in_active;
    ptr = in_ptr;
    unknown = in_unknown;
    opt = in_opt;

    for (int j = 0; j < int'(OPT_STEP); j++) begin
      logic inside_header;
      logic start;
      inside_header = (OPT_POS_W'(FIRST + j) < in_len);
      start = active && inside_header && (ptr == OPT_POS_W'(FIRST + j));

      if (start) begin
        if (in_group[j].kind == OPT_EOL) begin
          active  = 1'b0;
          unknown = 1'b0;
        end else if (in_group[j].bad) begin
          active = 1'b0;
          unknown = 1'b0;
          opt.malformed = 1'b1;
        end else begin
          ptr = in_group[j].next;
          unknown = (in_group[j].kind == OPT_UNKNOWN);
          unique case (in_group[j].kind)
            OPT_MSS: begin
              if (!opt.mss_present) begin
                opt.mss_present = 1'b1;
                opt.mss = {opt_byte(in_bytes, FIRST + j + 2), opt_byte(in_bytes, FIRST + j + 3)};
                opt.mss_offset = tcp_offset(FIRST + j);
              end
            end
            OPT_WS: begin
              if (!opt.ws_present) begin
                opt.ws_present = 1'b1;
                opt.ws_shift   = opt_byte(in_bytes, FIRST + j + 2);
                opt.ws_offset  = tcp_offset(FIRST + j);
              end
            end
            OPT_SACKP: opt.sackp_present = 1'b1;
            OPT_TS: begin
              if (!opt.ts_present) begin
                opt.ts_present = 1'b1;
                for (int b = 0; b < 4; b++) begin
                  opt.tsval[31-8*b-:8] = opt_byte(in_bytes, FIRST + j + 2 + b);
                  opt.tsecr[31-8*b-:8] = opt_byte(in_bytes, FIRST + j + 6 + b);
                end
                opt.ts_offset = tcp_offset(FIRST + j);
              end
            end
            default:   ;
          endcase
        end
      end

      opt.nop_mask[FIRST+j] = active && inside_header && unknown;
    end
  end

  // bytes still needed downstream, and the next group
  always_comb begin
    kept_bytes = '0;
    for (int i = NEXT_FIRST; i < int'(OPT_BYTES); i++) kept_bytes[i] = in_bytes[i];
  end

  always_comb begin
    for (int j = 0; j < int'(OPT_STEP); j++) begin
      next_group[j] = decode_opt_pos(in_bytes, NEXT_FIRST + j, in_len);
    end
  end

  // registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    out_bytes <= kept_bytes;
    out_len <= in_len;
    out_group <= next_group;
    out_active <= active;
    out_ptr <= ptr;
    out_unknown <= unknown;
    out_opt <= opt;
  end

  // assertions
`ifndef SYNTHESIS
  if (FIRST > 0) begin : g_pointer_ahead
    a_pointer_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid && in_active && (in_ptr < in_len) |-> in_ptr >= OPT_POS_W'(FIRST));
  end

  a_pointer_in_header :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_active |-> in_ptr <= in_len);
`endif

endmodule
