// 64-bit event counters with an atomic read of the high word
//
// Each counter is a 32-bit low half and a 32-bit high half with a registered
// carry between them, because a 64-bit increment does not fit one cycle. The
// value at any cycle is {high + carry, low}, so a read of the low word adds
// the pending carry when it captures the high word.
module wt_counters #(
    parameter  int unsigned COUNTERS = wt_ctrl_pkg::COUNTERS,
    localparam int unsigned HALF_W   = wt_ctrl_pkg::COUNT_HALF_W,
    localparam int unsigned CIDX_W   = wt_ctrl_pkg::COUNTER_IDX_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [COUNTERS-1:0] events,
    input  logic [  CIDX_W-1:0] read_index,
    input  logic                capture,
    output logic [  HALF_W-1:0] read_low,
    output logic [  HALF_W-1:0] captured_high
);

  logic [COUNTERS-1:0] events_q;
  logic [COUNTERS-1:0][HALF_W-1:0] low;
  logic [COUNTERS-1:0][HALF_W-1:0] high;
  logic [COUNTERS-1:0] carry;

  // events are registered before they count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) events_q <= '0;
    else events_q <= events;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low   <= '0;
      high  <= '0;
      carry <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (events_q[k]) low[k] <= low[k] + HALF_W'(1);
        carry[k] <= events_q[k] && low[k] == '1;
        if (carry[k]) high[k] <= high[k] + HALF_W'(1);
      end
    end
  end

  // read port
  logic [HALF_W-1:0] selected_high;
  logic selected_carry;

  always_comb begin
    read_low = '0;
    selected_high = '0;
    selected_carry = 1'b0;
    for (int k = 0; k < COUNTERS; k++) begin
      if (read_index == CIDX_W'(k)) begin
        read_low = low[k];
        selected_high = high[k];
        selected_carry = carry[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) captured_high <= '0;
    else if (capture) captured_high <= selected_high + HALF_W'(selected_carry);
  end

  // a pending carry means the low half has just wrapped
  logic [COUNTERS-1:0] low_zero;

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) low_zero[k] = low[k] == '0;
  end

  a_carry_after_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) (carry & ~low_zero) == '0);
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> int'(read_index) < COUNTERS);

endmodule
