module cro_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // no transfer in reset, outputs drop one edge after it asserts
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) history[1] && !rst_n && $past(!rst_n) |-> !out_valid);

  // overflow and underflow
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
  a_ready_when_space :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != COUNT_W'(DEPTH)));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // output held while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind cro_fifo cro_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cro_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
