module cro_seg_store_gram_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_store_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          job_valid,
    input logic          job_ready,
    input logic          hold,
    input logic          granted,
    input logic          idle,
    input logic          after_wait,
    input logic          write_valid,
    input logic          push_valid,
    input logic          push_ready,
    input plan_t         push_plan,
    input packet_beats_t push_beats,
    input packet_beats_t out_beats,
    input packet_beats_t written,
    input logic          read_valid,
    input logic          read_ready,
    input mem_addr_t     read_addr,
    input mem_beats_t    read_beats,
    input logic          free_valid,
    input logic          free_ready,
    input free_kind_e    free_kind,
    input block_ptr_t    free_ptr
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  a_reset_idle :
  assert property (@(posedge clk) history[1] && !$past(rst_n) |-> idle && !hold);

  // requests hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_addr
  ) && $stable(
      read_beats
  ));
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_kind
  ) && $stable(
      free_ptr
  ));
  a_push_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !push_ready |=> push_valid && $stable(
      push_plan
  ) && $stable(
      push_beats
  ));

  // A job is taken only while idle and waits for its after plan before any read. The store
  // stream is never held during that wait, because the after plan may still be on it.
  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> idle);
  a_read_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !after_wait);
  a_no_hold_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) after_wait |-> !hold);

  // the buffer is written only while the store stream is held between its packets, never
  // beyond the beats of the packet, and the packet is pushed whole
  a_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> hold && granted);
  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> written < out_beats);
  a_push_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> written == out_beats && push_beats == out_beats && out_beats != '0);

  // a chain gives back only blocks and leaves
  a_free_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> free_kind inside {FREE_BLOCK, FREE_NODE});

endmodule

bind cro_seg_store_gram cro_seg_store_gram_chk u_cro_seg_store_gram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_valid  (job_valid),
    .job_ready  (job_ready),
    .hold       (hold),
    .granted    (granted),
    .idle       (state == G_IDLE),
    .after_wait (state == G_AFTER),
    .write_valid(write_valid),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .push_plan  (push_plan),
    .push_beats (push_beats),
    .out_beats  (out_beats),
    .written    (written),
    .read_valid (read_valid),
    .read_ready (read_ready),
    .read_addr  (read_addr),
    .read_beats (read_beats),
    .free_valid (free_valid),
    .free_ready (free_ready),
    .free_kind  (free_kind),
    .free_ptr   (free_ptr)
);
