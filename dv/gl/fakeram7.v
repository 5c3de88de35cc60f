// ASAP7 fakeram7 macros, behavioural models for the gate-level check

// An enable or write enable that is not known leaves the read data unknown,
// and a write that may have happened at an unknown address spoils the whole
// array, so the check never reads a guess as a value.
module wt_gl_fakeram #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048,
    parameter AW = 11
) (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [   AW-1:0] addr_in,
    input  [WIDTH-1:0] wd_in,
    output [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data;
  integer i;

  assign rd_out = rd_data;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_data <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_data <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
    end
  end

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(39),
      .DEPTH(2048),
      .AW(11)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(256),
      .DEPTH(256),
      .AW(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(256),
      .DEPTH(64),
      .AW(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(32),
      .DEPTH(256),
      .AW(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x34 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(34),
      .DEPTH(256),
      .AW(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(64),
      .DEPTH(128),
      .AW(7)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x21 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [20:0] wd_in,
    output [20:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(21),
      .DEPTH(64),
      .AW(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x25 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [24:0] wd_in,
    output [24:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(25),
      .DEPTH(64),
      .AW(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [27:0] wd_in,
    output [27:0] rd_out
);

  wt_gl_fakeram #(
      .WIDTH(28),
      .DEPTH(64),
      .AW(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
