module cro_buf_reserve_chk
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter int BLOCK_W      = BLOCK_PTR_W,
    parameter int NODE_W       = NODE_PTR_W,
    parameter int ARRAY_W      = SEG_PTR_W,
    parameter int STAGE_BLOCKS = 96,
    parameter int STAGE_NODES  = 8,
    parameter int STAGE_ARRAYS = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input cfg_t                                           cfg,
    input logic                                           open,
    input logic     [RESERVERS-1:0]                       reserve_valid,
    input logic     [RESERVERS-1:0]                       reserve_ready,
    input logic     [RESERVERS-1:0][RESERVE_BLOCKS_W-1:0] incoming_blocks,
    input logic     [RESERVERS-1:0][ RESERVE_NODES_W-1:0] incoming_nodes,
    input logic     [RESERVERS-1:0]                       incoming_array,
    input logic     [RESERVERS-1:0]                       held_valid,
    input logic     [RESERVERS-1:0]                       head_pop,
    input reserve_e [RESERVERS-1:0]                       head_outcome,
    input logic     [RESERVERS-1:0][                15:0] head_blocks,
    input logic     [RESERVERS-1:0][                15:0] head_nodes,
    input logic     [RESERVERS-1:0][                15:0] head_array,
    input logic     [RESERVERS-1:0]                       grant_valid,
    input reserve_e [RESERVERS-1:0]                       grant,
    input logic     [RESERVERS-1:0]                       block_pop,
    input logic     [RESERVERS-1:0]                       node_pop,
    input logic     [RESERVERS-1:0]                       array_pop,
    input logic     [RESERVERS-1:0]                       decide,
    input logic     [RESERVERS-1:0]                       quota_fail,
    input logic                                           take,
    input reserve_e                                       chosen_outcome,
    input logic     [    BLOCK_W:0]                       free_blocks,
    input logic     [     NODE_W:0]                       free_nodes,
    input logic     [    ARRAY_W:0]                       free_arrays,
    input logic                                           pressure,
    input logic                                           block_pressure,
    input logic                                           node_pressure,
    input logic                                           array_pressure,
    input logic     [     NODE_W:0]                       node_low,
    input logic     [     NODE_W:0]                       node_high,
    input logic     [    ARRAY_W:0]                       array_low,
    input logic     [    ARRAY_W:0]                       array_high,
    input logic                                           event_valid,
    input logic     [BUF_STATS-1:0]                       stat_inc
);

  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // pops still owed to each client, counted from the cycle its grant is sent
  logic [RESERVERS-1:0][15:0] blocks_left;
  logic [RESERVERS-1:0][15:0] nodes_left;
  logic [RESERVERS-1:0][15:0] arrays_left;
  logic [RESERVERS-1:0]       granting;

  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    assign granting[c] = head_pop[c] && (head_outcome[c] == RESERVE_OK);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        blocks_left[c] <= '0;
        nodes_left[c]  <= '0;
        arrays_left[c] <= '0;
      end else begin
        blocks_left[c] <= blocks_left[c] + (granting[c] ? head_blocks[c] : '0) -
            16'(block_pop[c]);
        nodes_left[c] <= nodes_left[c] + (granting[c] ? head_nodes[c] : '0) - 16'(node_pop[c]);
        arrays_left[c] <= arrays_left[c] + (granting[c] ? head_array[c] : '0) -
            16'(array_pop[c]);
      end
    end

    // pops only of granted numbers
    m_block_pop_granted :
    assert property (@(posedge clk) disable iff (!rst_n) block_pop[c] |-> blocks_left[c] != '0);
    m_node_pop_granted :
    assert property (@(posedge clk) disable iff (!rst_n) node_pop[c] |-> nodes_left[c] != '0);
    m_array_pop_granted :
    assert property (@(posedge clk) disable iff (!rst_n) array_pop[c] |-> arrays_left[c] != '0);

    // client requests are held stable and fit the staging queues
    m_reserve_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid[c] && !reserve_ready[c] |=> reserve_valid[c] &&
        $stable(
        incoming_blocks[c]
    ) && $stable(
        incoming_nodes[c]
    ) && $stable(
        incoming_array[c]
    ));
    m_reserve_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid[c] |-> 32'(incoming_blocks[c]) <= STAGE_BLOCKS &&
        32'(incoming_nodes[c]) <= STAGE_NODES &&
        (STAGE_ARRAYS != 0 || !incoming_array[c]));

    // answers only of decided requests, never before the pool is opened
    a_ready_closed :
    assert property (@(posedge clk) !rst_n || !open |-> !reserve_ready[c]);
    a_grant_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        history[1] && $past(rst_n) |-> grant_valid[c] == $past(head_pop[c]));
    a_decide_held :
    assert property (@(posedge clk) disable iff (!rst_n) decide[c] |-> held_valid[c]);
    a_quota_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide[c] && quota_fail[c] |-> chosen_outcome == RESERVE_QUOTA);
  end

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decide));

  // free counts never exceed the sizes
  a_blocks_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> free_blocks <= cfg.pool_blocks[BLOCK_W:0]);
  a_nodes_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> free_nodes <= cfg.node_count[NODE_W:0]);
  a_arrays_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> free_arrays <= (ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2);

  // each gauge follows its marks with hysteresis, and pressure is high while any gauge is
  a_pressure_rise :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n
  ) && $rose(
      block_pressure
  ) |-> $past(
      free_blocks < cfg.low_watermark[BLOCK_W:0]
  ));
  a_pressure_fall :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n
  ) && $fell(
      block_pressure
  ) |-> $past(
      free_blocks > cfg.high_watermark[BLOCK_W:0]
  ));
  a_block_pressure_low :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_blocks < cfg.low_watermark[BLOCK_W:0]
  ) |-> block_pressure);
  a_node_pressure_low :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_nodes < node_low
  ) |-> node_pressure);
  a_node_pressure_high :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_nodes > node_high && free_nodes >= node_low
  ) |-> !node_pressure);
  a_node_pressure_hold :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_nodes >= node_low && free_nodes <= node_high
  ) |-> $stable(
      node_pressure
  ));
  a_array_pressure_low :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_arrays < array_low
  ) |-> array_pressure);
  a_array_pressure_high :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_arrays > array_high && free_arrays >= array_low
  ) |-> !array_pressure);
  a_array_pressure_hold :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rst_n && free_arrays >= array_low && free_arrays <= array_high
  ) |-> $stable(
      array_pressure
  ));
  a_pressure_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      pressure == (block_pressure || node_pressure || array_pressure));
  a_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_low == cfg.node_count[NODE_W:0] >> 4 && node_high == cfg.node_count[NODE_W:0] >> 3 &&
      array_low == ((ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2) >> 4 &&
      array_high == ((ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2) >> 3);

  // events and counts come from refusals of the previous decision
  a_event_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> $past(
      take
  ) && $past(
      chosen_outcome
  ) inside {RESERVE_POOL_EMPTY, RESERVE_NODES_EMPTY, RESERVE_ARRAYS_EMPTY});
  a_stat_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) stat_inc != '0 |-> $onehot(
      stat_inc
  ) && $past(
      take
  ) && $past(
      chosen_outcome
  ) != RESERVE_OK);

endmodule

bind cro_buf_reserve cro_buf_reserve_chk #(
    .BLOCK_W     (BLOCK_W),
    .NODE_W      (NODE_W),
    .ARRAY_W     (ARRAY_W),
    .STAGE_BLOCKS(STAGE_BLOCKS),
    .STAGE_NODES (STAGE_NODES),
    .STAGE_ARRAYS(STAGE_ARRAYS)
) u_cro_buf_reserve_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .open           (open),
    .reserve_valid  (reserve_valid),
    .reserve_ready  (reserve_ready),
    .incoming_blocks({incoming[1].blocks, incoming[0].blocks}),
    .incoming_nodes ({incoming[1].nodes, incoming[0].nodes}),
    .incoming_array ({incoming[1].array, incoming[0].array}),
    .head_pop       (head_pop),
    .head_outcome   ({answer[1][0].outcome, answer[0][0].outcome}),
    .head_blocks    ({16'(answer[1][0].blocks), 16'(answer[0][0].blocks)}),
    .head_nodes     ({16'(answer[1][0].nodes), 16'(answer[0][0].nodes)}),
    .head_array     ({16'(answer[1][0].array), 16'(answer[0][0].array)}),
    .held_valid     (held_valid),
    .grant_valid    (grant_valid),
    .grant          (grant),
    .block_pop      (block_pop),
    .node_pop       (node_pop),
    .array_pop      (array_pop),
    .decide         (decide),
    .quota_fail     (quota_fail),
    .take           (take),
    .chosen_outcome (chosen_outcome),
    .free_blocks    (free_blocks),
    .free_nodes     (free_nodes),
    .free_arrays    (free_arrays),
    .pressure       (pressure),
    .block_pressure (block_pressure),
    .node_pressure  (node_pressure),
    .array_pressure (array_pressure),
    .node_low       (node_low),
    .node_high      (node_high),
    .array_low      (array_low),
    .array_high     (array_high),
    .event_valid    (event_out.valid),
    .stat_inc       (stat.inc)
);
