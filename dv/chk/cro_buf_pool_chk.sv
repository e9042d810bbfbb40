module cro_buf_pool_chk
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter  int BLOCK_W      = BLOCK_PTR_W,
    parameter  int NODE_W       = NODE_PTR_W,
    parameter  int ARRAY_W      = SEG_PTR_W,
    parameter  int BLOCK_SPILL  = 384,
    parameter  int SMALL_SPILL  = 96,
    parameter  int STAGE_BLOCKS = 96,
    parameter  int STAGE_NODES  = 8,
    parameter  int STAGE_ARRAYS = 2,
    localparam int BLOCKS_W     = $clog2(STAGE_BLOCKS + 1),
    localparam int NODES_W      = $clog2(STAGE_NODES + 1),
    localparam int ARRAYS_W     = $clog2(STAGE_ARRAYS + 1),
    localparam int ANSWER_WAIT  = 2 * STAGE_BLOCKS + 8
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic open,

    input logic       [RESERVERS-1:0]                       reserve_valid,
    input logic       [RESERVERS-1:0]                       reserve_ready,
    input logic       [RESERVERS-1:0][RESERVE_BLOCKS_W-1:0] reserve_blocks,
    input logic       [RESERVERS-1:0][ RESERVE_NODES_W-1:0] reserve_nodes,
    input logic       [RESERVERS-1:0]                       reserve_array,
    input logic       [RESERVERS-1:0]                       grant_valid,
    input reserve_e   [RESERVERS-1:0]                       grant,
    input logic       [RESERVERS-1:0]                       block_pop,
    input block_ptr_t [RESERVERS-1:0]                       block_ptr,
    input logic       [RESERVERS-1:0]                       node_pop,
    input block_ptr_t [RESERVERS-1:0]                       node_ptr,
    input logic       [RESERVERS-1:0]                       array_pop,
    input block_ptr_t [RESERVERS-1:0]                       array_ptr,

    input logic [RESERVERS-1:0]               decide,
    input logic                               decide_ok,
    input logic [RESERVERS-1:0][BLOCKS_W-1:0] block_stage_held,
    input logic [RESERVERS-1:0][ NODES_W-1:0] node_stage_held,
    input logic [RESERVERS-1:0][ARRAYS_W-1:0] array_stage_held,

    input logic       [FREE_PORTS-1:0] free_valid,
    input logic       [FREE_PORTS-1:0] free_ready,
    input free_kind_e [FREE_PORTS-1:0] free_kind,
    input block_ptr_t [FREE_PORTS-1:0] free_ptr,

    input logic               block_free_valid,
    input logic               block_free_ready,
    input logic [BLOCK_W-1:0] block_free_ptr,
    input logic               node_free_valid,
    input logic               node_free_ready,
    input logic [ NODE_W-1:0] node_free_ptr,
    input logic               array_free_valid,
    input logic               array_free_ready,
    input logic [ARRAY_W-1:0] array_free_ptr,

    input logic [BLOCK_W:0] free_blocks,
    input logic [ NODE_W:0] free_nodes,
    input logic [ARRAY_W:0] free_arrays,

    input logic block_rd_valid,
    input logic block_rd_ready,
    input logic block_rsp_valid,
    input logic block_wr_valid,
    input logic stack_rd_valid,
    input logic stack_rd_ready,
    input logic stack_rsp_valid,
    input logic stack_wr_valid
);

  typedef struct packed {
    logic                ok;
    logic [BLOCKS_W-1:0] blocks;
    logic [NODES_W-1:0]  nodes;
    logic [ARRAYS_W-1:0] array;
  } answer_t;

  answer_t [RESERVERS-1:0]               request;
  answer_t [RESERVERS-1:0][         1:0] answers;
  logic    [RESERVERS-1:0][         1:0] answers_valid;
  logic    [RESERVERS-1:0][         1:0] outstanding;
  logic    [RESERVERS-1:0]               granted;
  logic    [RESERVERS-1:0][BLOCKS_W-1:0] granted_blocks;
  logic    [RESERVERS-1:0][ NODES_W-1:0] granted_nodes;
  logic    [RESERVERS-1:0][ARRAYS_W-1:0] granted_arrays;
  logic    [RESERVERS-1:0][BLOCKS_W-1:0] request_blocks;
  logic    [RESERVERS-1:0][ NODES_W-1:0] request_nodes;
  logic    [RESERVERS-1:0][ARRAYS_W-1:0] request_arrays;
  logic    [RESERVERS-1:0]               blocks_due;
  logic    [RESERVERS-1:0]               nodes_due;
  logic    [RESERVERS-1:0]               arrays_due;

  // requests and their answers, in order per client
  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    logic accept;
    logic to_head;

    assign accept  = reserve_valid[c] && reserve_ready[c];
    assign to_head = grant_valid[c] ? !answers_valid[c][1] : !answers_valid[c][0];

    always_ff @(posedge clk) begin
      if (accept) begin
        request[c] <= '{
            ok: 1'b0,
            blocks: BLOCKS_W'(reserve_blocks[c]),
            nodes: NODES_W'(reserve_nodes[c]),
            array: ARRAYS_W'(reserve_array[c])
        };
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answers_valid[c] <= '0;
        outstanding[c]   <= '0;
      end else begin
        outstanding[c] <= outstanding[c] + 2'(accept) - 2'(grant_valid[c]);
        if (grant_valid[c]) begin
          answers_valid[c] <= {1'b0, answers_valid[c][1]};
          answers[c][0]    <= answers[c][1];
        end
        if (decide[c]) begin
          answers_valid[c][to_head?0 : 1] <= 1'b1;
          answers[c][to_head?0 : 1] <= '{
              ok: decide_ok,
              blocks: request[c].blocks,
              nodes: request[c].nodes,
              array: request[c].array
          };
        end
      end
    end

    assign granted[c]        = grant_valid[c] && grant[c] == RESERVE_OK;
    assign granted_blocks[c] = answers[c][0].blocks;
    assign granted_nodes[c]  = answers[c][0].nodes;
    assign granted_arrays[c] = answers[c][0].array;
    assign request_blocks[c] = request[c].blocks;
    assign request_nodes[c]  = request[c].nodes;
    assign request_arrays[c] = request[c].array;

    // every decision is answered once, in order, with its outcome
    a_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid[c] |-> answers_valid[c][0] && (grant[c] == RESERVE_OK) == answers[c][0].ok &&
        grant[c] inside {RESERVE_OK, RESERVE_QUOTA, RESERVE_POOL_EMPTY, RESERVE_NODES_EMPTY,
        RESERVE_ARRAYS_EMPTY});
    a_decide_held :
    assert property (@(posedge clk) disable iff (!rst_n) decide[c] |-> outstanding[c] != '0);
  end

  cro_buf_own_chk #(
      .PTR_W  (BLOCK_W),
      .COUNT_W(BLOCKS_W),
      .STAGE_W(BLOCKS_W),
      .KIND   (FREE_BLOCK)
  ) u_blocks (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (open),
      .size         (cfg.pool_blocks[BLOCK_W:0]),
      .free_count   (free_blocks),
      .pop          (block_pop),
      .ptr          (block_ptr),
      .stage_held   (block_stage_held),
      .granted      (granted),
      .granted_count(granted_blocks),
      .decide       (decide),
      .decide_ok    (decide_ok),
      .request_count(request_blocks),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_kind    (free_kind),
      .free_ptr     (free_ptr),
      .stack_valid  (block_free_valid),
      .stack_ready  (block_free_ready),
      .stack_ptr    (block_free_ptr),
      .due          (blocks_due)
  );

  cro_buf_own_chk #(
      .PTR_W  (NODE_W),
      .COUNT_W(NODES_W),
      .STAGE_W(NODES_W),
      .KIND   (FREE_NODE)
  ) u_nodes (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (open),
      .size         (cfg.node_count[NODE_W:0]),
      .free_count   (free_nodes),
      .pop          (node_pop),
      .ptr          (node_ptr),
      .stage_held   (node_stage_held),
      .granted      (granted),
      .granted_count(granted_nodes),
      .decide       (decide),
      .decide_ok    (decide_ok),
      .request_count(request_nodes),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_kind    (free_kind),
      .free_ptr     (free_ptr),
      .stack_valid  (node_free_valid),
      .stack_ready  (node_free_ready),
      .stack_ptr    (node_free_ptr),
      .due          (nodes_due)
  );

  cro_buf_own_chk #(
      .PTR_W  (ARRAY_W),
      .COUNT_W(ARRAYS_W),
      .STAGE_W(ARRAYS_W),
      .KIND   (FREE_ARRAY)
  ) u_arrays (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (open),
      .size         ((ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2),
      .free_count   (free_arrays),
      .pop          (array_pop),
      .ptr          (array_ptr),
      .stage_held   (array_stage_held),
      .granted      (granted),
      .granted_count(granted_arrays),
      .decide       (decide),
      .decide_ok    (decide_ok),
      .request_count(request_arrays),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_kind    (free_kind),
      .free_ptr     (free_ptr),
      .stack_valid  (array_free_valid),
      .stack_ready  (array_free_ready),
      .stack_ptr    (array_free_ptr),
      .due          (arrays_due)
  );

  // a spill needs more entries than a pool this small has numbers
  if ((1 << BLOCK_W) < BLOCK_SPILL + 16 && (1 << NODE_W) < SMALL_SPILL + 16 &&
      (1 << ARRAY_W) < SMALL_SPILL + 16) begin : g_on_chip
    a_stacks_on_chip :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(block_rd_valid || block_wr_valid || stack_rd_valid || stack_wr_valid));
  end

  // answer wait, counted only while both clients pop at once and the stacks make no dram access
  logic [          5:0]      reads_out;
  logic                      calm;
  logic [RESERVERS-1:0][7:0] silent;

  assign calm = blocks_due == block_pop && nodes_due == node_pop && arrays_due == array_pop &&
      !(block_rd_valid || block_wr_valid || stack_rd_valid || stack_wr_valid) &&
      reads_out == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + 6'(block_rd_valid && block_rd_ready) +
          6'(stack_rd_valid && stack_rd_ready) - 6'(block_rsp_valid) - 6'(stack_rsp_valid);
    end
  end

  for (genvar c = 0; c < RESERVERS; c++) begin : g_progress
    always_ff @(posedge clk) begin
      if (!rst_n || !calm || outstanding[c] == '0 || grant_valid[c]) begin
        silent[c] <= '0;
      end else if (silent[c] != '1) begin
        silent[c] <= silent[c] + 8'd1;
      end
    end

    a_answer_wait :
    assert property (@(posedge clk) disable iff (!rst_n) silent[c] < 8'(ANSWER_WAIT));
  end

endmodule

bind cro_buf cro_buf_pool_chk #(
    .BLOCK_W     (BLOCK_W),
    .NODE_W      (NODE_W),
    .ARRAY_W     (ARRAY_W),
    .BLOCK_SPILL (BLOCK_SPILL),
    .SMALL_SPILL (SMALL_SPILL),
    .STAGE_BLOCKS(STAGE_BLOCKS),
    .STAGE_NODES (STAGE_NODES),
    .STAGE_ARRAYS(STAGE_ARRAYS)
) u_cro_buf_pool_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .open            (open),
    .reserve_valid   ({frag_buf.reserve_valid, seg_buf.reserve_valid}),
    .reserve_ready   ({frag_buf.reserve_ready, seg_buf.reserve_ready}),
    .reserve_blocks  ({frag_buf.reserve_blocks, seg_buf.reserve_blocks}),
    .reserve_nodes   ({frag_buf.reserve_nodes, seg_buf.reserve_nodes}),
    .reserve_array   ({frag_buf.reserve_array, seg_buf.reserve_array}),
    .grant_valid     ({frag_buf.grant_valid, seg_buf.grant_valid}),
    .grant           ({frag_buf.grant, seg_buf.grant}),
    .block_pop       ({frag_buf.block_pop, seg_buf.block_pop}),
    .block_ptr       ({frag_buf.block_ptr, seg_buf.block_ptr}),
    .node_pop        ({frag_buf.node_pop, seg_buf.node_pop}),
    .node_ptr        ({block_ptr_t'(frag_buf.node_ptr), block_ptr_t'(seg_buf.node_ptr)}),
    .array_pop       ({frag_buf.array_pop, seg_buf.array_pop}),
    .array_ptr       ({block_ptr_t'(frag_buf.array_ptr), block_ptr_t'(seg_buf.array_ptr)}),
    .decide          (u_reserve.decide),
    .decide_ok       (u_reserve.granted),
    .block_stage_held(u_reserve.block_held),
    .node_stage_held (u_reserve.node_held),
    .array_stage_held(u_reserve.array_held),
    .free_valid      (free_valid),
    .free_ready      (free_ready),
    .free_kind       (free_kind),
    .free_ptr        (free_ptr),
    .block_free_valid(block_free_valid),
    .block_free_ready(block_free_ready),
    .block_free_ptr  (block_free_ptr),
    .node_free_valid (node_free_valid),
    .node_free_ready (node_free_ready),
    .node_free_ptr   (node_free_ptr),
    .array_free_valid(array_free_valid),
    .array_free_ready(array_free_ready),
    .array_free_ptr  (array_free_ptr),
    .free_blocks     (reserve_free_blocks),
    .free_nodes      (reserve_free_nodes),
    .free_arrays     (reserve_free_arrays),
    .block_rd_valid  (block_rd.req_valid),
    .block_rd_ready  (block_rd.req_ready),
    .block_rsp_valid (block_rd.rsp_valid),
    .block_wr_valid  (block_wr.req_valid),
    .stack_rd_valid  (seg_stack_rd.req_valid),
    .stack_rd_ready  (seg_stack_rd.req_ready),
    .stack_rsp_valid (seg_stack_rd.rsp_valid),
    .stack_wr_valid  (seg_stack_wr.req_valid)
);
