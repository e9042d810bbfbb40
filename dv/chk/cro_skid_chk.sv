module cro_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // no transfer in reset, outputs drop one edge after it asserts
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) history[1] && !rst_n && $past(!rst_n) |-> !out_valid);

  // second entry only behind a stalled first
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !skid_valid);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // an accepted input never waits more than two cycles without a slot
  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |=> out_valid);

endmodule

bind cro_skid cro_skid_chk #(
    .WIDTH(WIDTH)
) u_cro_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
