module cro_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter bit WRITE_AHEAD = 1'b0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata
);

  // with the write ahead the address of a write was driven the cycle before its enable
  logic [ADDR_W-1:0] waddr_q;
  logic [ADDR_W-1:0] write_addr;

  always_ff @(posedge clk) waddr_q <= waddr;

  assign write_addr = WRITE_AHEAD ? waddr_q : waddr;

  a_waddr_range :
  assert property (@(posedge clk) we |-> int'(write_addr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);
  a_no_x_control :
  assert property (@(posedge clk) !$isunknown(we) && !$isunknown(re));
  a_rdata_held :
  assert property (@(posedge clk) !re |=> $stable(rdata));

endmodule

bind cro_ram_1r1w cro_ram_1r1w_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .WRITE_AHEAD(WRITE_AHEAD)
) u_cro_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);
