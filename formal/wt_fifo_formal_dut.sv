// Byte-wide instance of wt_fifo for the ordering proof
module wt_fifo_formal_dut #(
    parameter int unsigned DEPTH = 3,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    output logic          in_ready,
    input  logic [   7:0] in_data,
    output logic          out_valid,
    input  logic          out_ready,
    output logic [   7:0] out_data,
    output logic [CW-1:0] count
);

  wt_fifo #(
      .T    (logic [7:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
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

endmodule
