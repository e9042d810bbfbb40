module cro_arb_pri_chk #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic [      N-1:0] request,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index
);

  // purely combinational, so checked whenever an input moves
  always_comb begin
    a_onehot : assert ($onehot0(grant));
    a_subset : assert ((grant & ~request) == '0);
    a_work_conserving : assert ((request == '0) || (grant != '0));
    a_lowest_wins : assert ((grant == '0) || ((request & (grant - N'(1))) == '0));
    a_index : assert ((grant == '0) || (grant[grant_index] == 1'b1));
  end

endmodule

bind cro_arb_pri cro_arb_pri_chk #(
    .N(N)
) u_cro_arb_pri_chk (
    .request    (request),
    .grant      (grant),
    .grant_index(grant_index)
);
