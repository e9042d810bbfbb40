module cro_ram_1r1w_chk #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata
);

  a_waddr_range :
  assert property (@(posedge clk) we |-> int'(waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);
  a_no_x_control :
  assert property (@(posedge clk) !$isunknown(we) && !$isunknown(re));
  a_rdata_held :
  assert property (@(posedge clk) !re |=> $stable(rdata));

endmodule

bind cro_ram_1r1w cro_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cro_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);
