module cro_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n
);

  logic [STAGES-1:0] sync;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync <= '0;
    end else begin
      sync <= (sync << 1) | STAGES'(1'b1);
    end
  end

  assign rst_n = sync[STAGES-1];

endmodule
