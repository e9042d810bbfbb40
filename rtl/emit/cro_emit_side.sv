module cro_emit_side
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               push_valid,
    input  logic  [SIDE_W-1:0] push_queue,
    input  beat_t              push_beat,
    input  logic               push_ctx_valid,
    output logic               push_ready,

    input logic                  bind_valid,
    input logic     [SIDE_W-1:0] bind_queue,
    input flow_id_t              bind_flow_id,
    input logic                  bind_dir,

    input logic [SIDE_QUEUES-1:0] hold,

    output logic     [SIDE_QUEUES-1:0] bound,
    output flow_id_t [SIDE_QUEUES-1:0] bound_flow_id,
    output logic     [SIDE_QUEUES-1:0] bound_dir,
    output logic     [SIDE_QUEUES-1:0] more,

    output logic  [SIDE_QUEUES-1:0] out_valid,
    input  logic  [SIDE_QUEUES-1:0] out_ready,
    output beat_t [SIDE_QUEUES-1:0] out_beat,
    output logic  [SIDE_QUEUES-1:0] out_ctx_valid
);

  localparam int ENTRY_W = BEAT_W + 1;
  localparam int SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);

  logic [SIDE_QUEUES-1:0] in_ready;
  logic [SIDE_QUEUES-1:0] push;
  logic [SIDE_QUEUES-1:0][SIDE_COUNT_W-1:0] count;

  assign push_ready = in_ready[push_queue];

  for (genvar s = 0; s < SIDE_QUEUES; s++) begin : g_queue
    assign push[s] = push_valid && (push_queue == SIDE_W'(unsigned'(s)));

    cro_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(SIDE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[s]),
        .in_ready (in_ready[s]),
        .in_data  ({push_beat, push_ctx_valid}),
        .out_valid(out_valid[s]),
        .out_ready(out_ready[s]),
        .out_data ({out_beat[s], out_ctx_valid[s]}),
        .count    (count[s])
    );

    // a beat beyond the head, so a burst may go on past the head packet
    assign more[s] = count[s] > SIDE_COUNT_W'(unsigned'(1));

    // binding lasts while the queue holds beats or a user still refers to it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bound[s] <= 1'b0;
      end else if (bind_valid && (bind_queue == SIDE_W'(unsigned'(s)))) begin
        bound[s] <= 1'b1;
      end else if ((count[s] == '0) && !push[s] && !hold[s]) begin
        bound[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (bind_valid && (bind_queue == SIDE_W'(unsigned'(s)))) begin
        bound_flow_id[s] <= bind_flow_id;
        bound_dir[s]     <= bind_dir;
      end
    end
  end

endmodule
