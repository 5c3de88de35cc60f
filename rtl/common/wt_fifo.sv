// Small show-ahead FIFO in flops
//
// The pointers are one-hot rings, so a write enables one entry with a single
// gate and the head is read through an AND-OR select instead of a mux tree.
module wt_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    output logic          in_ready,
    input  T              in_data,
    output logic          out_valid,
    input  logic          out_ready,
    output T              out_data,
    output logic [CW-1:0] count
);

  localparam int unsigned W = $bits(T);

  logic [DEPTH-1:0][W-1:0] entries;
  logic [DEPTH-1:0] write_sel;
  logic [DEPTH-1:0] read_sel;
  logic push;
  logic pop;

  assign in_ready = (count != CW'(DEPTH));
  assign out_valid = (count != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [DEPTH-1:0] rotate(input logic [DEPTH-1:0] sel);
    return (DEPTH > 1) ? {sel[DEPTH-2:0], sel[DEPTH-1]} : sel;
  endfunction

  // storage
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push && write_sel[i]) entries[i] <= in_data;
    end
  end

  always_comb begin
    logic [W-1:0] head;
    head = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      head |= entries[i] & {W{read_sel[i]}};
    end
    out_data = T'(head);
  end

  // pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel <= DEPTH'(1);
      read_sel  <= DEPTH'(1);
      count     <= '0;
    end else begin
      if (push) write_sel <= rotate(write_sel);
      if (pop) read_sel <= rotate(read_sel);
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // handshake and level
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_pointers_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_sel) && $onehot(read_sel));

endmodule
