// SYN rate meters of the policy entries and the default
//
// Every meter counts the SYNs of its index in a common window of RATE_WINDOW
// cycles. A meter engages in the cycle its count passes RATE_HIGH and
// disengages at the end of a window whose count stayed at or below RATE_LOW.
// Only one meter counts in a cycle, so the increment and the high compare are
// shared. The grace period is kept as the cycle at which it ends, which a free
// running cycle count is compared against.
module wt_rate_meter #(
    parameter  int unsigned METERS  = wt_synp_pkg::POLICY_ENTRIES + 1,
    localparam int unsigned INDEX_W = wt_synp_pkg::POLICY_IDX_W,
    localparam int unsigned RATE_W  = wt_ctrl_pkg::RATE_W,
    localparam int unsigned TIMER_W = wt_ctrl_pkg::TIMER_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [ METERS-1:0][RATE_W-1:0] rate_high,
    input  logic [ METERS-1:0][RATE_W-1:0] rate_low,
    input  logic [TIMER_W-1:0]             rate_window,
    input  logic                           window_restart,
    input  logic [TIMER_W-1:0]             grace_cycles,
    input  logic                           hit_valid,
    input  logic [INDEX_W-1:0]             hit_index,
    input  logic                           hit_count,
    output logic                           hit_engaged,
    output logic                           hit_grace
);

  logic [TIMER_W-1:0] window_left;
  logic window_end;
  logic [METERS-1:0][RATE_W-1:0] count;
  logic [TIMER_W-1:0] now;
  logic [METERS-1:0][TIMER_W-1:0] grace_end;
  logic [METERS-1:0] engaged;
  logic [METERS-1:0] grace_open;
  logic [METERS-1:0] grace_over;
  logic [METERS-1:0] counting;
  logic [METERS-1:0] engaging;
  logic [METERS-1:0] quiet;
  logic [RATE_W-1:0] hit_value;
  logic [RATE_W-1:0] hit_limit;
  logic hit_exceeds;

  // window timer, 0 and 1 both end a window every cycle
  assign window_end = window_left[TIMER_W-1:1] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_left <= wt_ctrl_pkg::RATE_WINDOW_RESET;
    else if (window_end || window_restart) window_left <= rate_window;
    else window_left <= window_left - TIMER_W'(1);
  end

  // Only equality with now is checked, so a grace period of up to 2^32 - 1
  // cycles ends correctly across the wrap of the cycle count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + TIMER_W'(1);
  end

  // shared count and high compare, and the state seen before the request's own SYN
  always_comb begin
    hit_value   = '0;
    hit_limit   = '0;
    hit_engaged = 1'b0;
    hit_grace   = 1'b0;
    for (int m = 0; m < METERS; m++) begin
      if (hit_index == INDEX_W'(m)) begin
        hit_value   = count[m];
        hit_limit   = rate_high[m];
        hit_engaged = engaged[m];
        hit_grace   = engaged[m] && grace_open[m];
      end
    end
  end

  assign hit_exceeds = hit_value >= hit_limit;

  // per meter decisions, the SYN counted in the last cycle of a window is part of it
  always_comb begin
    for (int m = 0; m < METERS; m++) begin
      counting[m] = hit_valid && hit_count && hit_index == INDEX_W'(m);
      engaging[m] = counting[m] && hit_exceeds && !engaged[m];
      quiet[m] = {rate_low[m], 1'b0} >= {count[m], counting[m]};
      grace_over[m] = now == grace_end[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      engaged <= '0;
      grace_open <= '0;
      grace_end <= '0;
    end else begin
      for (int m = 0; m < METERS; m++) begin
        if (window_end) count[m] <= '0;
        else if (counting[m]) count[m] <= hit_value + RATE_W'(1);

        if (window_end && quiet[m]) begin
          engaged[m] <= 1'b0;
          grace_open[m] <= 1'b0;
        end else if (engaging[m]) begin
          engaged[m] <= 1'b1;
          grace_open[m] <= grace_cycles != '0;
          grace_end[m] <= now + grace_cycles;
        end else if (grace_over[m]) begin
          grace_open[m] <= 1'b0;
        end
      end
    end
  end

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> int'(hit_index) < METERS);
  a_grace_needs_engaged :
  assert property (@(posedge clk) disable iff (!rst_n) (grace_open & ~engaged) == '0);
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) counting[hit_index] |-> hit_value != '1);

endmodule
