module cro_ram_1r1w_macro #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 256,
    // write address and data arrive a cycle ahead of the write enable
    parameter  bit WRITE_AHEAD = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // fakeregfile shapes
  localparam int SHAPES = 3;
  localparam int SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int SHAPE_WIDTH[SHAPES] = '{64, 64, 46};

  // a narrow array packs a power of two of words side by side in one macro
  // row and writes one of them through the bit mask
  function automatic int fold_of(int tile_width);
    int fold = 1;
    while (2 * fold * WIDTH <= tile_width) begin
      fold = 2 * fold;
    end
    return fold;
  endfunction

  function automatic int rows_of(int tile_depth, int tile_width);
    int words = fold_of(tile_width) * tile_depth;
    return (DEPTH + words - 1) / words;
  endfunction

  function automatic int columns_of(int tile_width);
    return (fold_of(tile_width) * WIDTH + tile_width - 1) / tile_width;
  endfunction

  // fewest macro bits, then fewest macros
  function automatic int pick_shape();
    int best = 0;
    int best_tiles = 0;
    int best_bits = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      int tiles = rows_of(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]) * columns_of(SHAPE_WIDTH[shape]);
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
  localparam int FOLD = fold_of(TILE_WIDTH);
  localparam int ROWS = rows_of(TILE_DEPTH, TILE_WIDTH);
  localparam int COLUMNS = columns_of(TILE_WIDTH);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LANE_SHIFT = $clog2(FOLD);
  localparam int LANE_W = (FOLD > 1) ? LANE_SHIFT : 1;
  localparam int WORD_W = TILE_ADDR_W + ROW_W;
  localparam int SPAN_W = LANE_SHIFT + WORD_W;
  localparam int LINE_W = COLUMNS * TILE_WIDTH;
  localparam logic [SPAN_W-1:0] LANE_MASK = SPAN_W'(unsigned'(FOLD - 1));

  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;
  logic [LANE_W-1:0] read_lane;
  logic [LANE_W-1:0] read_lane_q;
  logic [ ROW_W-1:0] write_row;
  logic [ ROW_W-1:0] read_row;
  logic [ ROW_W-1:0] read_row_q;
  logic [LINE_W-1:0] write_line;
  logic [LINE_W-1:0] row_data   [ROWS];
  logic [LINE_W-1:0] read_line;

  function automatic logic [FOLD-1:0] lane_decode(logic [ADDR_W-1:0] addr);
    logic [FOLD-1:0] hot;
    hot = '0;
    for (int lane = 0; lane < FOLD; lane++) begin
      hot[lane] = LANE_W'(SPAN_W'(addr) & LANE_MASK) == LANE_W'(unsigned'(lane));
    end
    return hot;
  endfunction

  function automatic logic [LINE_W-1:0] lane_mask(logic [FOLD-1:0] hot);
    logic [LINE_W-1:0] mask;
    mask = '0;
    for (int lane = 0; lane < FOLD; lane++) begin
      mask[lane*WIDTH+:WIDTH] = {WIDTH{hot[lane]}};
    end
    return mask;
  endfunction

  // write port
  if (WRITE_AHEAD) begin : g_ahead
    always_ff @(posedge clk) begin
      write_addr <= waddr;
      write_data <= wdata;
    end
  end else begin : g_direct
    assign write_addr = waddr;
    assign write_data = wdata;
  end

  // address split
  assign write_word = WORD_W'(SPAN_W'(write_addr) >> LANE_SHIFT);
  assign read_word  = WORD_W'(SPAN_W'(raddr) >> LANE_SHIFT);
  assign read_lane  = LANE_W'(SPAN_W'(raddr) & LANE_MASK);
  assign write_row  = write_word[TILE_ADDR_W+:ROW_W];
  assign read_row   = read_word[TILE_ADDR_W+:ROW_W];

  // write data
  always_comb begin
    write_line = '0;
    write_line[FOLD*WIDTH-1:0] = {FOLD{write_data}};
  end

  // tiles
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_we;
    logic row_re;

    assign row_we = we && (write_row == ROW_W'(unsigned'(row)));
    assign row_re = re && (read_row == ROW_W'(unsigned'(row)));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [  FOLD-1:0] tile_hot;
      logic [LINE_W-1:0] tile_mask;

      // A macro of a folded array with the write ahead takes its lane mask from a decode register
      // of its own. Synthesis would otherwise merge the copies into one register that drives the
      // mask pins of every macro of the array unbuffered, and keep stops that.
      if (WRITE_AHEAD && FOLD > 1) begin : g_lane
        (* keep *)
        always_ff @(posedge clk) begin
          tile_hot <= lane_decode(waddr);
        end
      end else begin : g_shared
        assign tile_hot = lane_decode(write_addr);
      end

      assign tile_mask = lane_mask(tile_hot);

      if (SHAPE == 0) begin : g_128x64
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (read_word[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (write_word[TILE_ADDR_W-1:0]),
            .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (tile_mask[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_64x64
        fakeregfile_64x64 u_tile (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (read_word[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (write_word[TILE_ADDR_W-1:0]),
            .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (tile_mask[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_tile (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (read_word[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (write_word[TILE_ADDR_W-1:0]),
            .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (tile_mask[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // read select
  always_ff @(posedge clk) begin
    if (re) begin
      read_row_q  <= read_row;
      read_lane_q <= read_lane;
    end
  end

  assign read_line = row_data[read_row_q];

  always_comb begin
    rdata = read_line[WIDTH-1:0];
    for (int lane = 1; lane < FOLD; lane++) begin
      if (read_lane_q == LANE_W'(unsigned'(lane))) begin
        rdata = read_line[lane*WIDTH+:WIDTH];
      end
    end
  end

endmodule
