module cro_ram_1rw #(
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

`ifdef CRO_RAM_MACROS
  // synthesis places arrays past 4,096 bits in PDK macros and keeps smaller ones in flops
  localparam bit MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  if (MACRO) begin : g_macro
`ifdef CRO_RAM_MACROS
    cro_ram_1rw_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
