module cro_parse_build_chk (
    input logic clk,
    input logic rst_n,
    input logic res_valid,
    input logic res_in_ready
);

  // header results never refused
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_in_ready);

endmodule

bind cro_parse_build cro_parse_build_chk u_cro_parse_build_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .res_valid   (res_valid),
    .res_in_ready(res_in_ready)
);
