module cro_seg_ctrl_chk
  import cro_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic count_push,
    input logic count_room,
    input logic root_push,
    input logic root_room,
    input logic array_push,
    input logic array_room,
    input logic build_push,
    input logic build_room,
    input logic park_push,
    input logic park_room,
    input logic [LANES-1:0] enter_push,
    input logic [LANES-1:0] enter_room,
    input logic [LANES-1:0] list_push,
    input logic [LANES-1:0] list_room,
    input logic [LANES-1:0] end_push,
    input logic [LANES-1:0] end_room,
    input logic [PORTS-1:0] gram_push,
    input logic [PORTS-1:0] gram_room,
    input logic handle_push,
    input logic handle_room
);

  // these queues are pushed without looking at their ready, so a push must always find room
  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_push |-> count_room);
  a_root_room :
  assert property (@(posedge clk) disable iff (!rst_n) root_push |-> root_room);
  a_array_room :
  assert property (@(posedge clk) disable iff (!rst_n) array_push |-> array_room);
  a_build_room :
  assert property (@(posedge clk) disable iff (!rst_n) build_push |-> build_room);
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_room);
  a_enter_room :
  assert property (@(posedge clk) disable iff (!rst_n) (enter_push & ~enter_room) == '0);
  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) (list_push & ~list_room) == '0);
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) (end_push & ~end_room) == '0);
  a_gram_room :
  assert property (@(posedge clk) disable iff (!rst_n) (gram_push & ~gram_room) == '0);
  a_handle_room :
  assert property (@(posedge clk) disable iff (!rst_n) handle_push |-> handle_room);

endmodule

bind cro_seg_ctrl cro_seg_ctrl_chk u_cro_seg_ctrl_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count_push(seg.count_valid),
    .count_room(count_in_ready),
    .root_push (free_root_valid),
    .root_room (roots_in_ready),
    .array_push(free_array_valid),
    .array_room(arrays_in_ready),
    .build_push(u_back.u_reserve.build_valid),
    .build_room(u_back.u_reserve.fifo_in_ready),
    .park_push (park_valid),
    .park_room (u_miss.park_in_ready),
    .enter_push({u_ready.g_lane[1].u_spill.push_valid, u_ready.g_lane[0].u_spill.push_valid}),
    .enter_room({u_ready.g_lane[1].u_spill.enter_ready, u_ready.g_lane[0].u_spill.enter_ready}),
    .list_push ({u_ready.g_lane[1].u_list.in_valid, u_ready.g_lane[0].u_list.in_valid}),
    .list_room (u_ready.list_in_ready),
    .end_push  ({u_ready.g_lane[1].u_ends.in_valid, u_ready.g_lane[0].u_ends.in_valid}),
    .end_room  (u_ready.end_in_ready),
    .gram_push ({u_plan.g_gram[1].u_grams.in_valid, u_plan.g_gram[0].u_grams.in_valid}),
    .gram_room (u_plan.gram_in_ready),
    .handle_push(u_dying.last),
    .handle_room(u_dying.handle_in_ready)
);
