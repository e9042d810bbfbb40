module cro_seg_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic count_push,
    input logic count_room,
    input logic root_push,
    input logic root_room,
    input logic array_push,
    input logic array_room
);

  // these queues are pushed without looking at their ready, so a push must always find room
  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_push |-> count_room);
  a_root_room :
  assert property (@(posedge clk) disable iff (!rst_n) root_push |-> root_room);
  a_array_room :
  assert property (@(posedge clk) disable iff (!rst_n) array_push |-> array_room);

endmodule

bind cro_seg_ctrl cro_seg_ctrl_chk u_cro_seg_ctrl_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count_push(seg.count_valid),
    .count_room(count_in_ready),
    .root_push (free_root_valid),
    .root_room (roots_in_ready),
    .array_push(free_array_valid),
    .array_room(arrays_in_ready)
);
