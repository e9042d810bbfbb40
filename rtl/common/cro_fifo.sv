module cro_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int FLOP_BITS_MAX = 4096;

  logic push;
  logic pop;
  logic full;
  logic [PTR_W-1:0] wr_ptr;

  assign in_ready = rst_n && !full;
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      full  <= 1'b0;
    end else if (push != pop) begin
      count <= push ? count + COUNT_W'(1'b1) : count - COUNT_W'(1'b1);
      full  <= push && (count == COUNT_W'(unsigned'(DEPTH - 1)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (push) begin
      wr_ptr <= (wr_ptr == PTR_W'(unsigned'(DEPTH - 1))) ? '0 : wr_ptr + PTR_W'(unsigned'(1));
    end
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] rd_ptr;

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_ptr    <= '0;
        out_valid <= 1'b0;
      end else begin
        if (pop) begin
          rd_ptr <= (rd_ptr == PTR_W'(unsigned'(DEPTH - 1))) ? '0 : rd_ptr + PTR_W'(unsigned'(1));
        end
        if (push != pop) begin
          out_valid <= push || (count != COUNT_W'(1'b1));
        end
      end
    end

    assign out_data = mem[rd_ptr];

  end else begin : g_ram

    // two-entry prefetch stage behind the ram keeps one pop per cycle
    localparam int STAGE = 2;

    logic [COUNT_W-1:0] ram_count;
    logic [PTR_W-1:0] rd_ptr;
    logic ram_read;
    logic read_pending;
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] stage_data[STAGE];
    logic stage_head;
    logic stage_tail;
    logic [1:0] stage_count;
    logic [1:0] stage_claimed;

    assign stage_claimed = stage_count + {1'b0, read_pending} - {1'b0, pop};
    assign ram_read = (ram_count != '0) && (stage_claimed < 2'(unsigned'(STAGE)));

    cro_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (push),
        .waddr(wr_ptr),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(rd_ptr),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_count    <= '0;
        rd_ptr       <= '0;
        read_pending <= 1'b0;
        stage_head   <= 1'b0;
        stage_tail   <= 1'b0;
        stage_count  <= '0;
      end else begin
        ram_count    <= ram_count + COUNT_W'(push) - COUNT_W'(ram_read);
        read_pending <= ram_read;
        if (ram_read) begin
          rd_ptr <= (rd_ptr == PTR_W'(unsigned'(DEPTH - 1))) ? '0 : rd_ptr + PTR_W'(unsigned'(1));
        end
        if (read_pending) begin
          stage_tail <= !stage_tail;
        end
        if (pop) begin
          stage_head <= !stage_head;
        end
        stage_count <= stage_count + {1'b0, read_pending} - {1'b0, pop};
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending) begin
        stage_data[stage_tail] <= ram_rdata;
      end
    end

    assign out_valid = stage_count != '0;
    assign out_data  = stage_data[stage_head];

  end

endmodule
