// Single-port RAM wrapper for synthesis on ASAP7.
//
// Arrays up to SYNTH_MEMORY_MAX_BITS stay in flops. Larger ones are tiled onto
// the fakeram7 macro that needs the fewest tiles (then the least area), with
// columns side by side for width and rows for depth, and only the addressed
// row is enabled. Read data comes from the row of the last read, so a write
// cycle leaves rd_data as it was, provided the macro holds its output in
// cycles without a read.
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

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACROS = 9;

  // fakeram7 shapes and areas in thousandths of a square micrometre
  localparam int unsigned MACRO_WIDTH[MACROS] = '{39, 256, 256, 32, 34, 64, 21, 25, 28};
  localparam int unsigned MACRO_DEPTH[MACROS] = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam int unsigned MACRO_AREA[MACROS] = '{
      3353857,
      2751883,
      1517411,
      343985,
      365484,
      343985,
      56435,
      67185,
      75247
  };

  function automatic int unsigned tiles(input int unsigned tile_width,
                                        input int unsigned tile_depth);
    return ((WIDTH + tile_width - 1) / tile_width) * ((DEPTH + tile_depth - 1) / tile_depth);
  endfunction

  // fewest tiles, then least area
  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned m = 1; m < MACROS; m++) begin
      int unsigned count = tiles(MACRO_WIDTH[m], MACRO_DEPTH[m]);
      int unsigned best_count = tiles(MACRO_WIDTH[best], MACRO_DEPTH[best]);
      if (count < best_count || count == best_count && MACRO_AREA[m] < MACRO_AREA[best]) best = m;
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (wr_en) mem[addr] <= wr_data;
        else rd_data <= mem[addr];
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO = best_macro();
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLUMNS*TILE_WIDTH-1:0] padded_data;
    logic [TILE_AW-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] row_data;

    assign padded_data = (COLUMNS * TILE_WIDTH)'(wr_data);
    assign tile_addr = TILE_AW'(addr);
    assign row = (ROWS > 1) ? ROW_W'(addr >> TILE_AW) : '0;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wt_fakeram_sp #(
            .WIDTH(TILE_WIDTH),
            .DEPTH(TILE_DEPTH)
        ) u_tile (
            .clk    (clk),
            .ce     (en && row == ROW_W'(r)),
            .we     (wr_en),
            .addr   (tile_addr),
            .wr_data(padded_data[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_data(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // row of the last read
    always_ff @(posedge clk) begin
      if (en && !wr_en) read_row <= row;
    end

    assign rd_data = WIDTH'(row_data[read_row]);
  end

endmodule
