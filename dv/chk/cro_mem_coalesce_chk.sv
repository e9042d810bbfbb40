module cro_mem_coalesce_chk (
    input logic clk,
    input logic rst_n,
    input logic merge,
    input logic append,
    input logic close_waited,
    input logic close_full,
    input logic close_read
);

  // write coalescing
  c_beat_merged :
  cover property (@(posedge clk) disable iff (!rst_n) merge);
  c_beat_appended :
  cover property (@(posedge clk) disable iff (!rst_n) append);
  c_closed_by_wait :
  cover property (@(posedge clk) disable iff (!rst_n) close_waited);
  c_closed_full :
  cover property (@(posedge clk) disable iff (!rst_n) close_full);
  c_closed_by_read :
  cover property (@(posedge clk) disable iff (!rst_n) close_read);

endmodule

bind cro_mem_coalesce cro_mem_coalesce_chk u_cro_mem_coalesce_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .merge       (merge),
    .append      (append),
    .close_waited(close_idle && idle == COALESCE_WAIT[WAIT_W-1:0] && open_last != LAST_INDEX &&
                  !close_request),
    .close_full  (close_idle && open_last == LAST_INDEX),
    .close_read  (close_idle && close_request && open_last != LAST_INDEX)
);
