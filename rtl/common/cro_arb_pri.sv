module cro_arb_pri #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] request,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  assign grant = request & (~request + N'(1'b1));

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = INDEX_W'(unsigned'(i));
      end
    end
  end

endmodule
