module cro_mem_arb #(
    parameter  int N         = 13,
    parameter  int AGE_LIMIT = 64,
    localparam int INDEX_W   = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  localparam int AGE_W = $clog2(AGE_LIMIT + 1);

  logic [N-1:0][AGE_W-1:0] age;
  logic [N-1:0] aged;
  logic [N-1:0] aged_request;
  logic [N-1:0] aged_grant;
  logic [N-1:0] plain_grant;
  logic [INDEX_W-1:0] aged_index;
  logic [INDEX_W-1:0] plain_index;

  // waiting time per requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!request[i] || (advance && grant[i])) begin
          age[i] <= '0;
        end else if (!aged[i]) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      aged[i] = age[i] == AGE_LIMIT[AGE_W-1:0];
    end
  end

  // aged requesters first, fixed priority within each group
  assign aged_request = request & aged;

  cro_arb_pri #(
      .N(N)
  ) u_aged (
      .request    (aged_request),
      .grant      (aged_grant),
      .grant_index(aged_index)
  );

  cro_arb_pri #(
      .N(N)
  ) u_plain (
      .request    (request),
      .grant      (plain_grant),
      .grant_index(plain_index)
  );

  assign grant       = (aged_request != '0) ? aged_grant : plain_grant;
  assign grant_index = (aged_request != '0) ? aged_index : plain_index;

endmodule
