module cro_parse_slots_chk
  import cro_parse_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       commit_valid,
    input slot_kind_e commit_kind,
    input logic       pipe_q_in_ready,
    input logic       frag_q_in_ready,
    input logic       read_pipe_q,
    input logic       read_frag_q,
    input logic       pipe_out_in_ready,
    input logic       frag_out_in_ready,
    input logic       ram_read,
    input logic       reread_fire,
    input logic       send_fire,
    input logic       pipe_direct,
    input logic       frag_direct
);

  // send queues and output buffers never refuse
  a_pipe_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_kind == SLOT_PIPE |-> pipe_q_in_ready);
  a_frag_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_kind == SLOT_FRAG |-> frag_q_in_ready);
  a_pipe_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pipe_q || pipe_direct |-> pipe_out_in_ready);
  a_frag_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_frag_q || frag_direct |-> frag_out_in_ready);

  // a direct descriptor never meets a table read landing in the same buffer
  a_pipe_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_direct && read_pipe_q));
  a_frag_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(frag_direct && read_frag_q));

  // one table read a cycle, re-reads first
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(reread_fire && send_fire));
  a_read_needed :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read == (reread_fire || send_fire));

endmodule

bind cro_parse_slots cro_parse_slots_chk u_cro_parse_slots_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit_valid     (commit_valid),
    .commit_kind      (commit_kind),
    .pipe_q_in_ready  (pipe_q_in_ready),
    .frag_q_in_ready  (frag_q_in_ready),
    .read_pipe_q      (read_pipe_q),
    .read_frag_q      (read_frag_q),
    .pipe_out_in_ready(pipe_out_in_ready),
    .frag_out_in_ready(frag_out_in_ready),
    .ram_read         (ram_read),
    .reread_fire      (reread_valid && reread_ready),
    .send_fire        (send_fire),
    .pipe_direct      (pipe_direct),
    .frag_direct      (frag_direct)
);
