// TCP option parser, one header a cycle.
// The first register decodes the first group of option byte positions as if
// an option started at each. A chain of OPT_STAGES stages then walks the
// option starts OPT_STEP positions at a time, so the whole 40-byte option
// area takes OPT_STAGES + 1 cycles whatever its layout.
module wt_tcp_options #(
    parameter type opt_t = wt_synp_pkg::wt_opt_t
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           in_valid,
    input  wt_rx_parser_pkg::opt_bytes_t                                   in_bytes,
    input  logic                         [wt_rx_parser_pkg::OPT_POS_W-1:0] in_len,
    output logic                                                           opt_valid,
    output opt_t                                                           opt
);

  import wt_rx_parser_pkg::*;

  logic chain_valid[OPT_STAGES+1];
  opt_bytes_t chain_bytes[OPT_STAGES+1];
  logic [OPT_POS_W-1:0] chain_len[OPT_STAGES+1];
  wt_opt_group_t chain_group[OPT_STAGES+1];
  logic chain_active[OPT_STAGES+1];
  logic [OPT_POS_W-1:0] chain_ptr[OPT_STAGES+1];
  logic chain_unknown[OPT_STAGES+1];
  opt_t chain_opt[OPT_STAGES+1];
  wt_opt_group_t first_group;

  // first group decode
  always_comb begin
    for (int j = 0; j < int'(OPT_STEP); j++) first_group[j] = decode_opt_pos(in_bytes, j, in_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_valid[0] <= 1'b0;
    else chain_valid[0] <= in_valid;
  end

  always_ff @(posedge clk) begin
    chain_bytes[0] <= in_bytes;
    chain_len[0] <= in_len;
    chain_group[0] <= first_group;
    chain_active[0] <= (in_len != '0);
    chain_ptr[0] <= '0;
    chain_unknown[0] <= 1'b0;
    chain_opt[0] <= '0;
  end

  // start chain
  for (genvar k = 0; k < OPT_STAGES; k++) begin : g_stage
    wt_tcp_option_stage #(
        .FIRST(k * OPT_STEP),
        .opt_t(opt_t)
    ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (chain_valid[k]),
        .in_bytes   (chain_bytes[k]),
        .in_len     (chain_len[k]),
        .in_group   (chain_group[k]),
        .in_active  (chain_active[k]),
        .in_ptr     (chain_ptr[k]),
        .in_unknown (chain_unknown[k]),
        .in_opt     (chain_opt[k]),
        .out_valid  (chain_valid[k+1]),
        .out_bytes  (chain_bytes[k+1]),
        .out_len    (chain_len[k+1]),
        .out_group  (chain_group[k+1]),
        .out_active (chain_active[k+1]),
        .out_ptr    (chain_ptr[k+1]),
        .out_unknown(chain_unknown[k+1]),
        .out_opt    (chain_opt[k+1])
    );
  end

  assign opt_valid = chain_valid[OPT_STAGES];
  assign opt = chain_opt[OPT_STAGES];

  // assertions
`ifndef SYNTHESIS
  a_chain_ends_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_valid && chain_active[OPT_STAGES] |-> chain_ptr[OPT_STAGES] == chain_len[OPT_STAGES]);

  a_mask_inside_options :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_valid |-> (opt.nop_mask >> chain_len[OPT_STAGES]) == '0);
`endif

endmodule
