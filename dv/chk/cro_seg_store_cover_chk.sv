module cro_seg_store_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic read_issued,
    input logic overwrite,
    input logic differ,
    input logic replace,
    input logic idle,
    input logic clearing
);

  // overlapped bytes read back, compared and replaced
  c_compare_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_issued && !overwrite);
  c_overwrite_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_issued && overwrite);
  c_differ_kept :
  cover property (@(posedge clk) disable iff (!rst_n) differ && !replace);
  c_differ_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) differ && replace);

  // a new node written whole, from an idle start and behind another write item
  c_clear_first :
  cover property (@(posedge clk) disable iff (!rst_n) clearing && !$past(clearing) && $past(idle));
  c_clear_follow :
  cover property (@(posedge clk) disable iff (!rst_n) clearing && !$past(clearing) && !$past(idle));

endmodule

bind cro_seg_store_port cro_seg_store_cover_chk u_cro_seg_store_cover_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_issued(block_read && rd.req_ready),
    .overwrite  (walk_overwrite),
    .differ     (return_differ),
    .replace    (return_write_valid),
    .idle       (e_state == E_IDLE),
    .clearing   (e_state == E_CLEAR)
);
