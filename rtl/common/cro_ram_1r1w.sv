module cro_ram_1r1w #(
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

`ifdef CRO_RAM_MACROS
  // synthesis places arrays past 4,096 bits in PDK macros and keeps smaller ones in flops
  localparam bit MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  if (MACRO) begin : g_macro
`ifdef CRO_RAM_MACROS
    cro_ram_1r1w_macro #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .WRITE_AHEAD(WRITE_AHEAD)
    ) u_macro (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [ WIDTH-1:0] mem        [DEPTH];
    logic [ADDR_W-1:0] write_addr;
    logic [ WIDTH-1:0] write_data;

    if (WRITE_AHEAD) begin : g_ahead
      always_ff @(posedge clk) begin
        write_addr <= waddr;
        write_data <= wdata;
      end
    end else begin : g_direct
      assign write_addr = waddr;
      assign write_data = wdata;
    end

    // a read of the address being written returns the old contents
    always_ff @(posedge clk) begin
      if (we) begin
        mem[write_addr] <= write_data;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
