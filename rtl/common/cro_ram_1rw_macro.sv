module cro_ram_1rw_macro #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // fakeram7 shapes
  localparam int SHAPES = 3;
  localparam int SHAPE_DEPTH[SHAPES] = '{256, 64, 2048};
  localparam int SHAPE_WIDTH[SHAPES] = '{256, 256, 39};

  // fewest macro bits, then fewest macros
  function automatic int pick_shape();
    int best = 0;
    int best_tiles = 0;
    int best_bits = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      int rows = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
      int tiles = rows * ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
      int bits = tiles * SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
      if (shape == 0 || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
        best = shape;
        best_tiles = tiles;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  localparam int SHAPE = pick_shape();
  localparam int TILE_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int TILE_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int SPAN_W = TILE_ADDR_W + ROW_W;
  localparam int LINE_W = COLUMNS * TILE_WIDTH;

  logic [SPAN_W-1:0] word;
  logic [ ROW_W-1:0] row_select;
  logic [ ROW_W-1:0] read_row_q;
  logic [LINE_W-1:0] write_line;
  logic [LINE_W-1:0] row_data   [ROWS];
  logic [LINE_W-1:0] read_line;

  assign word       = SPAN_W'(addr);
  assign row_select = word[TILE_ADDR_W+:ROW_W];

  always_comb begin
    write_line = '0;
    write_line[WIDTH-1:0] = wdata;
  end

  // tiles
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_ce;

    assign row_ce = req && (row_select == ROW_W'(unsigned'(row)));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (SHAPE == 0) begin : g_256x256
        fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(word[TILE_ADDR_W-1:0]),
            .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_64x256
        fakeram7_64x256 u_tile (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(word[TILE_ADDR_W-1:0]),
            .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_tile (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(word[TILE_ADDR_W-1:0]),
            .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // read select
  always_ff @(posedge clk) begin
    if (req && !we) begin
      read_row_q <= row_select;
    end
  end

  assign read_line = row_data[read_row_q];
  assign rdata = read_line[WIDTH-1:0];

endmodule
