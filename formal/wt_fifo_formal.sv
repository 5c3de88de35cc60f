// Ordering and conservation of wt_fifo, followed through one tracked element
module wt_fifo_formal #(
    parameter int unsigned DEPTH = 3,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready,
    input logic       track_now
);

  logic in_ready;
  logic out_valid;
  logic [7:0] out_data;
  logic [CW-1:0] count;

  // the instance takes its depth from the same -G setting
  wt_fifo_formal_dut u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic push;
  logic pop;
  logic tracking;
  logic [7:0] tracked_data;
  logic [CW-1:0] ahead;
  logic [CW-1:0] level;
  logic tracked_out;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign tracked_out = tracking && pop && (ahead == '0);

  // shadow level and the tracked element
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
      tracking <= 1'b0;
      tracked_data <= '0;
      ahead <= '0;
    end else begin
      level <= level + CW'(push) - CW'(pop);
      if (tracked_out) tracking <= 1'b0;
      else if (tracking && pop) ahead <= ahead - CW'(1);
      if (push && track_now && !tracking) begin
        tracking <= 1'b1;
        tracked_data <= in_data;
        ahead <= level - CW'(pop);
      end
    end
  end

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // reset in the first cycle only
  always_comb begin
    if (!past_valid)
      assume (!rst_n);
      else assume (rst_n);
  end

  // level and flags
  always_comb begin
    if (rst_n) begin
      assert (count == level);
      assert (int'(level) <= DEPTH);
      assert (in_ready == (int'(level) < DEPTH));
      assert (out_valid == (level != '0));
    end
  end

  // tracked element leaves in order and once
  always_comb begin
    if (rst_n && tracking) assert (ahead < level);
    if (rst_n && tracked_out) assert (out_data == tracked_data);
  end

  // stalled output holds
  logic stalled_q;
  logic [7:0] stalled_data_q;

  always_ff @(posedge clk) begin
    stalled_q <= rst_n && out_valid && !out_ready;
    stalled_data_q <= out_data;
  end

  a_out_stable_fv :
  assert property (@(posedge clk) !rst_n || !stalled_q || (out_valid && out_data == stalled_data_q));
`else
  // level and flags
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) count == level);
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (int'(level) < DEPTH) && out_valid == (level != '0));

  // tracked element leaves in order and once
  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < level);
  a_tracked_data :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_out |-> out_data == tracked_data);

  // stalled output holds
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
