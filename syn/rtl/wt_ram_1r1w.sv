// One-read one-write RAM wrapper for synthesis on ASAP7.
//
// Arrays up to SYNTH_MEMORY_MAX_BITS stay in flops. Larger ones are tiled onto
// the fakeregfile macro that needs the fewest tiles (then the least area),
// with columns side by side for width and rows for depth. The read data comes
// from the row of the last read, and every write mask is tied high.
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

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACROS = 3;

  // fakeregfile shapes and areas in thousandths of a square micrometre
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_AREA[MACROS] = '{275188, 229324, 82413};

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
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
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
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] last_read_row;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] row_data;

    assign padded_data = (COLUMNS * TILE_WIDTH)'(wr_data);
    assign write_row = (ROWS > 1) ? ROW_W'(wr_addr >> TILE_AW) : '0;
    assign read_row = (ROWS > 1) ? ROW_W'(rd_addr >> TILE_AW) : '0;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wt_fakeregfile #(
            .WIDTH(TILE_WIDTH),
            .DEPTH(TILE_DEPTH)
        ) u_tile (
            .clk    (clk),
            .wr_en  (wr_en && write_row == ROW_W'(r)),
            .wr_addr(TILE_AW'(wr_addr)),
            .wr_data(padded_data[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (rd_en && read_row == ROW_W'(r)),
            .rd_addr(TILE_AW'(rd_addr)),
            .rd_data(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) last_read_row <= read_row;
    end

    assign rd_data = WIDTH'(row_data[last_read_row]);
  end

endmodule
