module cro_rst_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n
);

  localparam int EDGES_W = $clog2(STAGES + 1);

  // rising clock edges seen since the pin went high
  logic [EDGES_W-1:0] edges;
  logic               armed;

  // nothing is known before the pin has been low once
  initial armed = 1'b0;

  always @(negedge rst_n_in) begin
    armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges <= '0;
    end else if (edges != EDGES_W'(STAGES)) begin
      edges <= edges + EDGES_W'(1);
    end
  end

  // asserted with the pin, released on exactly the last stage
  always_comb begin
    if (armed) begin
      a_release_timing : assert (rst_n == (edges == EDGES_W'(STAGES)));
    end
  end

endmodule

bind cro_rst_sync cro_rst_sync_chk #(
    .STAGES(STAGES)
) u_cro_rst_sync_chk (
    .clk     (clk),
    .rst_n_in(rst_n_in),
    .rst_n   (rst_n)
);
