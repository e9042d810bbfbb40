module cro_flow_chk
  import cro_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic     [PORTS-1:0] desc_ready,
    input logic     [      5:0] ctl_ready,
    input logic     [PORTS-1:0] reread_valid,
    input logic     [PORTS-1:0] verdict_valid,
    input logic     [PORTS-1:0] verdict_ready,
    input verdict_t [PORTS-1:0] verdict_data,
    input logic                 seg_op_valid,
    input logic                 seg_op_ready,
    input seg_op_t              seg_op,
    input logic                 seg_delete_room,
    input logic                 seg_data_room,
    input logic                 table_ready
);

  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // nothing is taken in reset or before the table is swept
  a_desc_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |-> desc_ready == '0 && ctl_ready == '0);
  a_desc_before_sweep :
  assert property (@(posedge clk) history == 2'b11 && !table_ready |-> desc_ready == '0 && ctl_ready == '0);
  a_quiet_after_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |=> reread_valid == '0 && verdict_valid == '0 &&
      !seg_op_valid);

  // a verdict without a flow names none
  for (genvar p = 0; p < PORTS; p++) begin : g_no_flow
    a_no_flow_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_valid[p] && !verdict_data[p].flow_valid |->
        verdict_data[p].flow_id == '0 && !verdict_data[p].dir);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_verdict_stable :
    assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
        verdict_valid[p] && !verdict_ready[p] |=> verdict_valid[p] && $stable(
        verdict_data[p]
    ));
  end

  a_seg_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      seg_op_valid && !seg_op_ready |=> seg_op_valid && $stable(
      seg_op
  ));

  // a deletion or valid rst is first offered only while cro_seg has room for it
  a_whole_flow_room :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      seg_op_valid && seg_op.op inside {SEG_DELETE, SEG_FLUSH_ALL} &&
      !$past(seg_op_valid && !seg_op_ready && rst_n) |-> seg_delete_room);

  // and a data operation only while it has room for a stream end
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      seg_op_valid && seg_op.op inside {SEG_DATA, SEG_DATAGRAM} &&
      !$past(seg_op_valid && !seg_op_ready && rst_n) |-> seg_data_room);

endmodule

bind cro_flow cro_flow_chk u_cro_flow_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_ready     (desc_ready),
    .ctl_ready      (ctl_ready),
    .reread_valid   (reread_valid),
    .verdict_valid  (verdict_valid),
    .verdict_ready  (verdict_ready),
    .verdict_data   (verdict_data),
    .seg_op_valid   (seg.op_valid),
    .seg_op_ready   (seg.op_ready),
    .seg_op         (seg.op),
    .seg_delete_room(seg.delete_room),
    .seg_data_room  (seg.data_room),
    .table_ready    (table_ready)
);
