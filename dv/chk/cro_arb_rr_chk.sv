module cro_arb_rr_chk #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] request,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index
);

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0);
  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> grant[grant_index]);

  // a winner that advanced loses to any other requester next time
  a_rotates :
  assert property (@(posedge clk) disable iff (!rst_n) advance && grant != '0 ##1 (request & ~$past(
      grant
  )) != '0 |-> grant != $past(
      grant
  ));

endmodule

bind cro_arb_rr cro_arb_rr_chk #(
    .N(N)
) u_cro_arb_rr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);
