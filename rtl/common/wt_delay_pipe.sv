// Fixed-latency record delay. Records wider than a few flops per stage are held
// in a 1R1W RAM used as a circular buffer; only the valid bits sit in flops.
module wt_delay_pipe #(
    parameter type T = logic [31:0],
    parameter int unsigned LATENCY = 8,
    parameter int unsigned RAM_MIN_LATENCY = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  T     in_data,
    output logic out_valid,
    output T     out_data
);

  logic [LATENCY-1:0] valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_line <= '0;
    else valid_line <= {valid_line[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_line[LATENCY-1];

  if (LATENCY < RAM_MIN_LATENCY) begin : g_flops
    T stages[LATENCY];

    always_ff @(posedge clk) begin
      stages[0] <= in_data;
      for (int i = 1; i < LATENCY; i++) stages[i] <= stages[i-1];
    end

    assign out_data = stages[LATENCY-1];
  end else begin : g_ram
    localparam int unsigned DEPTH = 2 ** $clog2(LATENCY);
    localparam int unsigned AW = $clog2(DEPTH);

    logic [AW-1:0] wr_addr;

    // read LATENCY-1 behind the write, the RAM adds the last cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wr_addr <= '0;
      else wr_addr <= wr_addr + AW'(1);
    end

    wt_ram_1r1w #(
        .WIDTH($bits(T)),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (1'b1),
        .wr_addr(wr_addr),
        .wr_data(in_data),
        .rd_en  (1'b1),
        .rd_addr(wr_addr - AW'(LATENCY - 1)),
        .rd_data(out_data)
    );
  end

  if (LATENCY < 2) begin : g_latency_check
    $error("wt_delay_pipe needs LATENCY of 2 or more");
  end

endmodule
