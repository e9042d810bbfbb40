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

    input logic                      bind_valid,
    input logic         [SIDE_W-1:0] bind_queue,
    input flow_id_t                  bind_flow_id,
    input logic                      bind_dir,
    input logic                      bind_present,
    input cache_index_t              bind_index,

    input  flow_id_t              ahead_flow_id,
    input  logic                  ahead_dir,
    output logic                  head_match,
    output logic     [SIDE_W-1:0] match_queue,
    output logic                  any_free,
    output logic     [SIDE_W-1:0] free_queue,
    output logic                  ahead_match,

    input  logic         [CACHE_ENTRIES-1:0] entry_ready,
    input  logic                             refused,
    input  logic                             refused_present,
    input  cache_index_t                     refused_index,
    input  logic                             pass,
    output logic                             pick_valid,
    output logic         [       SIDE_W-1:0] pick,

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

  // queues bound to the head's direction and to the direction behind it, and a free queue
  always_comb begin
    head_match  = 1'b0;
    ahead_match = 1'b0;
    any_free    = 1'b0;
    match_queue = '0;
    free_queue  = '0;
    for (int s = SIDE_QUEUES - 1; s >= 0; s--) begin
      if (bound[s] && (bound_flow_id[s] == bind_flow_id) && (bound_dir[s] == bind_dir)) begin
        head_match  = 1'b1;
        match_queue = SIDE_W'(unsigned'(s));
      end
      if (bound[s] && (bound_flow_id[s] == ahead_flow_id) && (bound_dir[s] == ahead_dir)) begin
        ahead_match = 1'b1;
      end
      if (!bound[s]) begin
        any_free   = 1'b1;
        free_queue = SIDE_W'(unsigned'(s));
      end
    end
  end

  // entry each queue waits for, learned from the head lookup or a refused claim
  logic [SIDE_QUEUES-1:0] known;
  cache_index_t [SIDE_QUEUES-1:0] index;
  logic [SIDE_QUEUES-1:0] can;
  logic [SIDE_W-1:0] pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else if (bind_valid) begin
      known[bind_queue] <= bind_present;
    end else if (refused) begin
      known[pick] <= refused_present;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_valid) begin
      index[bind_queue] <= bind_index;
    end else if (refused) begin
      index[pick] <= refused_index;
    end
  end

  // candidates for a claim, round robin
  always_comb begin
    for (int s = 0; s < SIDE_QUEUES; s++) begin
      can[s] = bound[s] && out_valid[s] && (!known[s] || entry_ready[index[s]]);
    end
    pick_valid = 1'b0;
    pick       = pointer;
    for (int k = SIDE_QUEUES - 1; k >= 0; k--) begin
      if (can[pointer+SIDE_W'(unsigned'(k))]) begin
        pick_valid = 1'b1;
        pick       = pointer + SIDE_W'(unsigned'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (pass && pick_valid) begin
      pointer <= pick + SIDE_W'(unsigned'(1));
    end
  end

endmodule
