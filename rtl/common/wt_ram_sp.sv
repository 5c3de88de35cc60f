// Single-port RAM wrapper without write mask, simulation model
module wt_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr_en,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  // a write cycle leaves the read data unchanged
  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) mem[addr] <= wr_data;
      else rd_data <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge clk) begin
    if (en) assert (int'(addr) < DEPTH);
  end
`endif

endmodule
