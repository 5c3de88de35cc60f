// One 1R1W ASAP7 fakeregfile macro, picked by shape
module wt_fakeregfile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in ('1),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else if (WIDTH == 64 && DEPTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in ('1),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else if (WIDTH == 46 && DEPTH == 32) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in ('1),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else begin : g_unknown
    $error("wt_fakeregfile has no %0d x %0d macro", DEPTH, WIDTH);
  end

endmodule
