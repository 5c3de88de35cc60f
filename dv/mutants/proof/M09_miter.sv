// Product and mutant copies of wt_cookie on shared inputs, for mutant row M09
//
// We prove the two copies equal in three parts, because two free power-up
// states make the solver compare two whole SipHash pipelines bit by bit:
// 1. The x copies carry an x mask for every bit (Yosys xprop) and start with
//    every flop without reset at x. Their out_valid is never x, and out_rsp
//    is never x while out_valid is set, so those values do not depend on the
//    power-up state and the zero copies below stand for every power-up.
// 2. The zero copies start with those flops at 0, and each has the result of
//    its MSS tree (best_index, best_value) cut out to ports. The product's
//    result goes back into the product, and into the mutant in place of its
//    own. The two results are compared every cycle, so on every trace the
//    mutant copy sees what its own tree gives, and its pipeline after the
//    tree gets the same inputs as the product's, which lets Yosys merge them.
// 3. The zero copies' out_valid and, while set, out_rsp are compared.
module wt_cookie_miter
  import wt_synp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           in_valid,
    input wt_cookie_req_t in_req,
    input wt_cookie_cfg_t cfg
);

  localparam int unsigned MSS_W = 16;

  // x copies
  logic gold_x_valid;
  logic gold_x_valid_mask;
  wt_cookie_rsp_t gold_x_rsp_mask;
  logic gate_x_valid;
  logic gate_x_valid_mask;
  wt_cookie_rsp_t gate_x_rsp_mask;

  wt_cookie_gold_x u_gold_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_req     (in_req),
      .cfg        (cfg),
      .out_valid_d(gold_x_valid),
      .out_valid_x(gold_x_valid_mask),
      .out_rsp_d  (),
      .out_rsp_x  (gold_x_rsp_mask)
  );

  wt_cookie_gate_x u_gate_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_req     (in_req),
      .cfg        (cfg),
      .out_valid_d(gate_x_valid),
      .out_valid_x(gate_x_valid_mask),
      .out_rsp_d  (),
      .out_rsp_x  (gate_x_rsp_mask)
  );

  // zero copies
  logic gold_valid;
  logic gate_valid;
  wt_cookie_rsp_t gold_rsp;
  wt_cookie_rsp_t gate_rsp;
  logic [MSS_IDX_W-1:0] gold_best_index;
  logic [MSS_W-1:0] gold_best_value;
  logic [MSS_IDX_W-1:0] gate_best_index;
  logic [MSS_W-1:0] gate_best_value;

  wt_cookie_gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_req      (in_req),
      .cfg         (cfg),
      .out_valid   (gold_valid),
      .out_rsp     (gold_rsp),
      .best_index  (gold_best_index),
      .best_value  (gold_best_value),
      .best_index_i(gold_best_index),
      .best_value_i(gold_best_value)
  );

  wt_cookie_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_req      (in_req),
      .cfg         (cfg),
      .out_valid   (gate_valid),
      .out_rsp     (gate_rsp),
      .best_index  (gate_best_index),
      .best_value  (gate_best_value),
      .best_index_i(gold_best_index),
      .best_value_i(gold_best_value)
  );

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Reset is assumed in the first cycle and is free after it. The requests
  // are free as well, because the engine's one-operation rule only concerns
  // generate_cookie, which the engine does not read.
  always_comb begin
    if (!past_valid) assume (!rst_n);
  end

  // power-up state never reaches a valid response
  always_comb begin
    assert (!gold_x_valid_mask);
    if (gold_x_valid) assert (gold_x_rsp_mask == '0);
    assert (!gate_x_valid_mask);
    if (gate_x_valid) assert (gate_x_rsp_mask == '0);
  end

  // MSS tree result, equal from the first cycle since both start at 0
  always_comb begin
    assert (gate_best_index == gold_best_index);
    assert (gate_best_value == gold_best_value);
  end

  // The response registers have no reset and load every cycle, so outside
  // out_valid they hold power-up or idle values. The verdict unit uses a
  // response only from a cycle with out_valid set, so the data is compared
  // then.
  always_comb begin
    assert (gate_valid == gold_valid);
    if (gold_valid) assert (gate_rsp == gold_rsp);
  end

endmodule
