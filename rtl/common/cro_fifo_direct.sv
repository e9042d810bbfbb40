module cro_fifo_direct #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // An entry that finds the fifo empty waits in a register of its own, because a fifo on ram
  // takes three cycles from push to head. Entries that come while the register is full go
  // through the fifo, behind it.
  logic               direct_valid;
  logic               direct_take;
  logic [  WIDTH-1:0] direct_data;
  logic               queue_valid;
  logic [  WIDTH-1:0] queue_data;
  logic [COUNT_W-1:0] queue_count;

  assign direct_take = in_valid && !direct_valid && queue_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid <= 1'b0;
    end else if (direct_take) begin
      direct_valid <= 1'b1;
    end else if (out_ready) begin
      direct_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (direct_take) begin
      direct_data <= in_data;
    end
  end

  cro_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && !direct_take),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(queue_valid),
      .out_ready(out_ready && !direct_valid),
      .out_data (queue_data),
      .count    (queue_count)
  );

  assign out_valid = direct_valid || queue_valid;
  assign out_data  = direct_valid ? direct_data : queue_data;

endmodule
