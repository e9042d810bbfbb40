module cro_flow_dispatch_chk
  import cro_pkg::*;
#(
    parameter int WAITS  = 8,
    parameter int WAIT_W = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic     [      LANES-1:0]     done_valid,
    input logic     [      LANES-1:0]     done_ready,
    input logic                           fire,
    input logic                           alloc_valid,
    input logic                           alloc_take,
    input logic                           id_take,
    input logic     [      WAITS-1:0]     wait_used,
    input logic     [      WAITS-1:0]     wait_id_valid,
    input logic     [      WAITS-1:0]     wait_id_need,
    input logic                           seg_op_valid,
    input logic     [     WAIT_W-1:0]     op_index,
    input seg_op_e                        seg_code
);

  // drain-done slots
  a_done_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_ready & (done_ready - 1'b1)) == '0 && (done_ready & ~done_valid) == '0);

  // flow IDs taken ahead of a datagram's store
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid);
  a_id_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) id_take |-> !fire);
  a_id_in_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_id_valid & ~wait_used) == '0);
  a_store_has_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_op_valid |-> !wait_id_need[op_index]);
  a_store_names_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_op_valid && wait_id_valid[op_index] |-> seg_code == SEG_DATAGRAM);

endmodule

bind cro_flow_dispatch cro_flow_dispatch_chk #(
    .WAITS (WAITS),
    .WAIT_W(WAIT_W)
) u_cro_flow_dispatch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .done_valid   (done_valid),
    .done_ready   (done_ready),
    .fire         (fire),
    .alloc_valid  (alloc_valid),
    .alloc_take   (alloc_take),
    .id_take      (id_take),
    .wait_used    (wait_used),
    .wait_id_valid(wait_id_valid),
    .wait_id_need (wait_id_need),
    .seg_op_valid (seg_op_valid),
    .op_index     (op_index),
    .seg_code     (seg_op.op)
);
