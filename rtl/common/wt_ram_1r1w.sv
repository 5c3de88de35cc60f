// One-read one-write RAM wrapper, simulation model
module wt_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // a read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

`ifndef SYNTHESIS
  always_ff @(posedge clk) begin
    if (wr_en) assert (int'(wr_addr) < DEPTH);
    if (rd_en) assert (int'(rd_addr) < DEPTH);
  end
`endif

endmodule
