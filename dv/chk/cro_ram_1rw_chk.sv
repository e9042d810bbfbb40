module cro_ram_1rw_chk #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] rdata
);

  a_addr_range :
  assert property (@(posedge clk) req |-> int'(addr) < DEPTH);
  a_no_x_control :
  assert property (@(posedge clk) !$isunknown(req) && (!req || !$isunknown(we)));
  a_rdata_held :
  assert property (@(posedge clk) !(req && !we) |=> $stable(rdata));

endmodule

bind cro_ram_1rw cro_ram_1rw_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cro_ram_1rw_chk (
    .clk  (clk),
    .req  (req),
    .we   (we),
    .addr (addr),
    .rdata(rdata)
);
