module cro_arb_rr #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  // requesters at or above the pointer go first
  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;

  assign masked       = request & mask;
  assign grant_masked = masked & (~masked + N'(1'b1));
  assign grant_plain  = request & (~request + N'(1'b1));
  assign grant        = (masked != '0) ? grant_masked : grant_plain;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = INDEX_W'(unsigned'(i));
      end
    end
  end

  // pointer moves past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && (request != '0)) begin
      mask <= ~(grant | (grant - N'(1'b1)));
    end
  end

endmodule
