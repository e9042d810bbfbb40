module cro_buf_proof
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter  int BLOCK_W      = 4,
    parameter  int NODE_W       = 4,
    parameter  int ARRAY_W      = 4,
    parameter  int STAGE_BLOCKS = 8,
    parameter  int STAGE_NODES  = 4,
    parameter  int STAGE_ARRAYS = 2,
    localparam int BLOCKS_W     = $clog2(STAGE_BLOCKS + 1),
    localparam int NODES_W      = $clog2(STAGE_NODES + 1),
    localparam int ARRAYS_W     = $clog2(STAGE_ARRAYS + 1)
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic open,
    input logic init,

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
    input logic [RESERVERS-1:0]               held_valid,
    input logic [RESERVERS-1:0][         1:0] answer_valid,
    input logic                               decide_ok,
    input logic [RESERVERS-1:0]               block_staged,
    input logic [RESERVERS-1:0]               node_staged,
    input logic [RESERVERS-1:0]               array_staged,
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
    input logic               block_alloc_valid,
    input logic               block_alloc_ready,
    input logic [BLOCK_W-1:0] block_alloc_ptr,
    input logic               node_free_valid,
    input logic               node_free_ready,
    input logic [ NODE_W-1:0] node_free_ptr,
    input logic               node_alloc_valid,
    input logic               node_alloc_ready,
    input logic [ NODE_W-1:0] node_alloc_ptr,
    input logic               array_free_valid,
    input logic               array_free_ready,
    input logic [ARRAY_W-1:0] array_free_ptr,
    input logic               array_alloc_valid,
    input logic               array_alloc_ready,
    input logic [ARRAY_W-1:0] array_alloc_ptr,

    input logic [BLOCK_W:0] free_blocks,
    input logic [ NODE_W:0] free_nodes,
    input logic [ARRAY_W:0] free_arrays,

    input logic [STAGE_BLOCKS-1:0][BLOCK_W-1:0] block_queue0,
    input logic [STAGE_BLOCKS-1:0][BLOCK_W-1:0] block_queue1,
    input logic [RESERVERS-1:0][$clog2(STAGE_BLOCKS)-1:0] block_queue_rd,
    input logic [RESERVERS-1:0][$clog2(STAGE_BLOCKS)-1:0] block_queue_wr,
    input logic [RESERVERS-1:0][BLOCKS_W-1:0] block_queue_count,
    input logic [RESERVERS-1:0] block_queue_full,
    input logic [RESERVERS-1:0][BLOCKS_W-1:0] block_owed,

    input logic [STAGE_NODES-1:0][NODE_W-1:0] node_queue0,
    input logic [STAGE_NODES-1:0][NODE_W-1:0] node_queue1,
    input logic [RESERVERS-1:0][$clog2(STAGE_NODES)-1:0] node_queue_rd,
    input logic [RESERVERS-1:0][$clog2(STAGE_NODES)-1:0] node_queue_wr,
    input logic [RESERVERS-1:0][NODES_W-1:0] node_queue_count,
    input logic [RESERVERS-1:0] node_queue_full,
    input logic [RESERVERS-1:0][NODES_W-1:0] node_owed,

    input logic [STAGE_ARRAYS-1:0][ARRAY_W-1:0] array_queue0,
    input logic [STAGE_ARRAYS-1:0][ARRAY_W-1:0] array_queue1,
    input logic [RESERVERS-1:0][$clog2(STAGE_ARRAYS)-1:0] array_queue_rd,
    input logic [RESERVERS-1:0][$clog2(STAGE_ARRAYS)-1:0] array_queue_wr,
    input logic [RESERVERS-1:0][ARRAYS_W-1:0] array_queue_count,
    input logic [RESERVERS-1:0] array_queue_full,
    input logic [RESERVERS-1:0][ARRAYS_W-1:0] array_owed,

    input logic [FREE_PORTS-1:0] skid_out_valid,
    input logic [FREE_PORTS-1:0][2+BLOCK_PTR_W-1:0] skid_out_data,
    input logic [FREE_PORTS-1:0] skid_valid,
    input logic [FREE_PORTS-1:0][2+BLOCK_PTR_W-1:0] skid_data,

    input logic block_rd_valid,
    input logic block_rd_ready,
    input logic block_rsp_valid,
    input logic block_rsp_last,
    input logic block_wr_valid,
    input logic block_wr_rsp_valid,

    input logic stack_rd_valid,
    input logic stack_rd_ready,
    input logic stack_rsp_valid,
    input logic stack_rsp_last,
    input logic stack_wr_valid,
    input logic stack_wr_rsp_valid
);

  typedef struct packed {
    logic                ok;
    logic [BLOCKS_W-1:0] blocks;
    logic [NODES_W-1:0]  nodes;
    logic [ARRAYS_W-1:0] array;
  } answer_t;

  logic             started = 1'b0;
  logic             live;
  logic [BLOCK_W:0] pool_size;
  logic [ NODE_W:0] node_size;
  logic [ARRAY_W:0] array_size;
  cfg_t             cfg_q;
  logic             cfg_ok;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started <= 1'b1;
    cfg_q   <= cfg;
  end

  assign live = started && rst_n;

  m_reset :
  assume property (@(posedge clk) rst_n == started);

  // sizes fixed, quota and watermarks free
  assign cfg_ok = cfg.pool_blocks <= (BLOCK_PTR_W + 1)'(1 << BLOCK_W) &&
      cfg.node_count <= 22'(1 << NODE_W) && cfg.seg_array_log2 <= 5'(ARRAY_W) &&
      (!started || (cfg.pool_blocks == cfg_q.pool_blocks && cfg.node_count == cfg_q.node_count &&
      cfg.seg_array_log2 == cfg_q.seg_array_log2));

  m_cfg :
  assume property (@(posedge clk) cfg_ok);

  assign pool_size  = cfg.pool_blocks[BLOCK_W:0];
  assign node_size  = cfg.node_count[NODE_W:0];
  assign array_size = (ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2;

  // requests held stable, sized for the staging queues, answered in order
  logic    [RESERVERS-1:0]                       waiting_q = '0;
  logic    [RESERVERS-1:0][RESERVE_BLOCKS_W-1:0] blocks_q;
  logic    [RESERVERS-1:0][ RESERVE_NODES_W-1:0] nodes_q;
  logic    [RESERVERS-1:0]                       array_q;
  answer_t [RESERVERS-1:0]                       request;
  answer_t [RESERVERS-1:0][                 1:0] answers;
  logic    [RESERVERS-1:0][                 1:0] answers_valid = '0;
  logic    [RESERVERS-1:0]                       granted;
  logic    [RESERVERS-1:0][                 1:0] outstanding = '0;
  logic    [RESERVERS-1:0]                       request_ok;
  logic    [RESERVERS-1:0]                       answer_ok;

  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    logic accept;
    logic push_answer;
    logic head_free;

    assign accept = reserve_valid[c] && reserve_ready[c];
    assign request_ok[c] = 32'(reserve_blocks[c]) <= STAGE_BLOCKS &&
        32'(reserve_nodes[c]) <= STAGE_NODES &&
        (!waiting_q[c] || (reserve_valid[c] && reserve_blocks[c] == blocks_q[c] &&
        reserve_nodes[c] == nodes_q[c] && reserve_array[c] == array_q[c]));

    m_request :
    assume property (@(posedge clk) !live || !reserve_valid[c] || request_ok[c]);
    m_request_held :
    assume property (@(posedge clk) !live || !waiting_q[c] || reserve_valid[c]);

    always_ff @(posedge clk) begin
      waiting_q[c] <= live && reserve_valid[c] && !reserve_ready[c];
      blocks_q[c]  <= reserve_blocks[c];
      nodes_q[c]   <= reserve_nodes[c];
      array_q[c]   <= reserve_array[c];
      if (accept) begin
        request[c].ok     <= 1'b0;
        request[c].blocks <= BLOCKS_W'(reserve_blocks[c]);
        request[c].nodes  <= NODES_W'(reserve_nodes[c]);
        request[c].array  <= ARRAYS_W'(reserve_array[c]);
      end
    end

    // decided requests wait here for their answers
    assign push_answer = decide[c];
    assign head_free   = grant_valid[c];

    always_ff @(posedge clk) begin
      if (!live) begin
        answers_valid[c] <= '0;
        outstanding[c]   <= '0;
      end else begin
        outstanding[c] <= outstanding[c] + 2'(accept) - 2'(grant_valid[c]);
        if (head_free) begin
          answers_valid[c] <= {1'b0, answers_valid[c][1]};
          answers[c][0]    <= answers[c][1];
        end
        if (push_answer) begin
          if (head_free ? !answers_valid[c][1] : !answers_valid[c][0]) begin
            answers_valid[c][0] <= 1'b1;
            answers[c][0] <= '{
                ok: decide_ok,
                blocks: request[c].blocks,
                nodes: request[c].nodes,
                array: request[c].array
            };
          end else begin
            answers_valid[c][1] <= 1'b1;
            answers[c][1] <= '{
                ok: decide_ok,
                blocks: request[c].blocks,
                nodes: request[c].nodes,
                array: request[c].array
            };
          end
        end
      end
    end

    assign granted[c] = grant_valid[c] && grant[c] == RESERVE_OK;
    assign answer_ok[c] = answers_valid[c][0] && (grant[c] == RESERVE_OK) == answers[c][0].ok &&
        grant[c] inside {RESERVE_OK, RESERVE_QUOTA, RESERVE_POOL_EMPTY, RESERVE_NODES_EMPTY,
        RESERVE_ARRAYS_EMPTY};

`ifdef CRO_PROOF_COUNTS
    // every decision is answered once, in order, with its outcome
    a_answer :
    assert property (@(posedge clk) !live || !grant_valid[c] || answer_ok[c]);
`endif
`ifdef CRO_PROOF_DECIDE
    logic waiting_ok;

    // lemma for induction: each accepted request is held, decided or being answered
    assign waiting_ok = 3'(outstanding[c]) == 3'(held_valid[c]) + 3'(answer_valid[c][0]) +
        3'(answer_valid[c][1]) + 3'(grant_valid[c]) &&
        (!answer_valid[c][1] || answer_valid[c][0]) && !(grant_valid[c] && answer_valid[c][1]);

    a_waiting :
    assert property (@(posedge clk) !live || waiting_ok);
    a_decide_held :
    assert property (@(posedge clk) !live || !decide[c] || outstanding[c] != '0);
`endif
  end

  // one resource kind each
  logic [RESERVERS-1:0][BLOCKS_W-1:0] granted_blocks;
  logic [RESERVERS-1:0][ NODES_W-1:0] granted_nodes;
  logic [RESERVERS-1:0][ARRAYS_W-1:0] granted_arrays;
  logic [RESERVERS-1:0][BLOCKS_W-1:0] request_blocks;
  logic [RESERVERS-1:0][ NODES_W-1:0] request_nodes;
  logic [RESERVERS-1:0][ARRAYS_W-1:0] request_arrays;

  for (genvar c = 0; c < RESERVERS; c++) begin : g_counts
    assign granted_blocks[c] = answers[c][0].blocks;
    assign granted_nodes[c]  = answers[c][0].nodes;
    assign granted_arrays[c] = answers[c][0].array;
    assign request_blocks[c] = request[c].blocks;
    assign request_nodes[c]  = request[c].nodes;
    assign request_arrays[c] = request[c].array;
  end


  cro_buf_proof_kind #(
      .PTR_W  (BLOCK_W),
      .COUNT_W(BLOCKS_W),
      .STAGE_W(BLOCKS_W),
      .KIND   (FREE_BLOCK),
      .DEPTH  (STAGE_BLOCKS)
  ) u_blocks (
      .clk           (clk),
      .live          (live),
      .open          (open),
      .size          (pool_size),
      .free_count    (free_blocks),
      .pop           (block_pop),
      .ptr           (block_ptr),
      .staged        (block_staged),
      .stage_held    (block_stage_held),
      .granted       (granted),
      .granted_count (granted_blocks),
      .decide        (decide),
      .decide_ok     (decide_ok),
      .request_count (request_blocks),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_kind     (free_kind),
      .free_ptr      (free_ptr),
      .stack_valid   (block_free_valid),
      .stack_ready   (block_free_ready),
      .stack_ptr     (block_free_ptr),
      .init          (init),
      .alloc_valid   (block_alloc_valid),
      .alloc_ready   (block_alloc_ready),
      .alloc_ptr     (block_alloc_ptr),
      .queue0        (block_queue0),
      .queue1        (block_queue1),
      .queue_rd      (block_queue_rd),
      .queue_wr      (block_queue_wr),
      .queue_count   (block_queue_count),
      .queue_full    (block_queue_full),
      .owed          (block_owed),
      .skid_out_valid(skid_out_valid),
      .skid_out_data (skid_out_data),
      .skid_valid    (skid_valid),
      .skid_data     (skid_data)
  );

  cro_buf_proof_kind #(
      .PTR_W  (NODE_W),
      .COUNT_W(NODES_W),
      .STAGE_W(NODES_W),
      .KIND   (FREE_NODE),
      .DEPTH  (STAGE_NODES)
  ) u_nodes (
      .clk           (clk),
      .live          (live),
      .open          (open),
      .size          (node_size),
      .free_count    (free_nodes),
      .pop           (node_pop),
      .ptr           (node_ptr),
      .staged        (node_staged),
      .stage_held    (node_stage_held),
      .granted       (granted),
      .granted_count (granted_nodes),
      .decide        (decide),
      .decide_ok     (decide_ok),
      .request_count (request_nodes),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_kind     (free_kind),
      .free_ptr      (free_ptr),
      .stack_valid   (node_free_valid),
      .stack_ready   (node_free_ready),
      .stack_ptr     (node_free_ptr),
      .init          (init),
      .alloc_valid   (node_alloc_valid),
      .alloc_ready   (node_alloc_ready),
      .alloc_ptr     (node_alloc_ptr),
      .queue0        (node_queue0),
      .queue1        (node_queue1),
      .queue_rd      (node_queue_rd),
      .queue_wr      (node_queue_wr),
      .queue_count   (node_queue_count),
      .queue_full    (node_queue_full),
      .owed          (node_owed),
      .skid_out_valid(skid_out_valid),
      .skid_out_data (skid_out_data),
      .skid_valid    (skid_valid),
      .skid_data     (skid_data)
  );

  cro_buf_proof_kind #(
      .PTR_W  (ARRAY_W),
      .COUNT_W(ARRAYS_W),
      .STAGE_W(ARRAYS_W),
      .KIND   (FREE_ARRAY),
      .DEPTH  (STAGE_ARRAYS)
  ) u_arrays (
      .clk           (clk),
      .live          (live),
      .open          (open),
      .size          (array_size),
      .free_count    (free_arrays),
      .pop           (array_pop),
      .ptr           (array_ptr),
      .staged        (array_staged),
      .stage_held    (array_stage_held),
      .granted       (granted),
      .granted_count (granted_arrays),
      .decide        (decide),
      .decide_ok     (decide_ok),
      .request_count (request_arrays),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_kind     (free_kind),
      .free_ptr      (free_ptr),
      .stack_valid   (array_free_valid),
      .stack_ready   (array_free_ready),
      .stack_ptr     (array_free_ptr),
      .init          (init),
      .alloc_valid   (array_alloc_valid),
      .alloc_ready   (array_alloc_ready),
      .alloc_ptr     (array_alloc_ptr),
      .queue0        (array_queue0),
      .queue1        (array_queue1),
      .queue_rd      (array_queue_rd),
      .queue_wr      (array_queue_wr),
      .queue_count   (array_queue_count),
      .queue_full    (array_queue_full),
      .owed          (array_owed),
      .skid_out_valid(skid_out_valid),
      .skid_out_data (skid_out_data),
      .skid_valid    (skid_valid),
      .skid_data     (skid_data)
  );

`ifdef CRO_PROOF_KIND
  // one kind in use per run keeps the search small, the other two stacks stay idle
  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_kind
    m_free_kind :
    assume property (@(posedge clk) !live || !free_valid[p] ||
        free_kind[p] == free_kind_e'(`CRO_PROOF_KIND));
  end

  for (genvar c = 0; c < RESERVERS; c++) begin : g_kind_request
    m_request_kind :
    assume property (@(posedge clk) !reserve_valid[c] ||
        ((`CRO_PROOF_KIND == FREE_BLOCK || reserve_blocks[c] == '0) &&
        (`CRO_PROOF_KIND == FREE_NODE || reserve_nodes[c] == '0) &&
        (`CRO_PROOF_KIND == FREE_ARRAY || !reserve_array[c])));
  end
`else
  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_kind
    m_free_kind :
    assume property (@(posedge clk) !live || !free_valid[p] ||
        free_kind[p] inside {FREE_BLOCK, FREE_NODE, FREE_ARRAY});
  end
`endif

  // dram answers only reads it was given
  cro_buf_proof_dram #(
      .READS(8)
  ) u_block_dram (
      .clk         (clk),
      .live        (live),
      .rd_valid    (block_rd_valid),
      .rd_ready    (block_rd_ready),
      .rsp_valid   (block_rsp_valid),
      .rsp_last    (block_rsp_last),
      .wr_rsp_valid(block_wr_rsp_valid)
  );

  cro_buf_proof_dram #(
      .READS(16)
  ) u_stack_dram (
      .clk         (clk),
      .live        (live),
      .rd_valid    (stack_rd_valid),
      .rd_ready    (stack_rd_ready),
      .rsp_valid   (stack_rsp_valid),
      .rsp_last    (stack_rsp_last),
      .wr_rsp_valid(stack_wr_rsp_valid)
  );

`ifdef CRO_PROOF_CUT
  // lemma for induction: nothing is requested or answered before the pool opens
  a_closed :
  assert property (@(posedge clk) !live || open || (held_valid == '0 && answer_valid == '0 &&
      grant_valid == '0 && outstanding == '0 && answers_valid == '0));
`else
  // sixteen numbers never fill the three cache rows a spill needs
  a_stacks_on_chip :
  assert property (@(posedge clk) !live || !(block_rd_valid || block_wr_valid ||
      stack_rd_valid || stack_wr_valid));
`endif


endmodule

bind cro_buf cro_buf_proof #(
    .BLOCK_W     (BLOCK_W),
    .NODE_W      (NODE_W),
    .ARRAY_W     (ARRAY_W),
    .STAGE_BLOCKS(STAGE_BLOCKS),
    .STAGE_NODES (STAGE_NODES),
    .STAGE_ARRAYS(STAGE_ARRAYS)
) u_cro_buf_proof (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .open(open),
    .init(init),
    .reserve_valid({frag_buf.reserve_valid, seg_buf.reserve_valid}),
    .reserve_ready({frag_buf.reserve_ready, seg_buf.reserve_ready}),
    .reserve_blocks({frag_buf.reserve_blocks, seg_buf.reserve_blocks}),
    .reserve_nodes({frag_buf.reserve_nodes, seg_buf.reserve_nodes}),
    .reserve_array({frag_buf.reserve_array, seg_buf.reserve_array}),
    .grant_valid({frag_buf.grant_valid, seg_buf.grant_valid}),
    .grant({frag_buf.grant, seg_buf.grant}),
    .block_pop({frag_buf.block_pop, seg_buf.block_pop}),
    .block_ptr({frag_buf.block_ptr, seg_buf.block_ptr}),
    .node_pop({frag_buf.node_pop, seg_buf.node_pop}),
    .node_ptr({block_ptr_t'(frag_buf.node_ptr), block_ptr_t'(seg_buf.node_ptr)}),
    .array_pop({frag_buf.array_pop, seg_buf.array_pop}),
    .array_ptr({block_ptr_t'(frag_buf.array_ptr), block_ptr_t'(seg_buf.array_ptr)}),
    .decide(u_reserve.decide),
    .held_valid(u_reserve.held_valid),
    .answer_valid(u_reserve.answer_valid),
    .decide_ok(u_reserve.granted),
    .block_staged(u_reserve.u_blocks.staged),
    .node_staged(u_reserve.u_nodes.staged),
    .array_staged(u_reserve.u_arrays.staged),
    .block_stage_held(u_reserve.block_held),
    .node_stage_held(u_reserve.node_held),
    .array_stage_held(u_reserve.array_held),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_kind(free_kind),
    .free_ptr(free_ptr),
    .block_free_valid(block_free_valid),
    .block_free_ready(block_free_ready),
    .block_alloc_valid(block_alloc_valid),
    .block_alloc_ready(block_alloc_ready),
    .block_alloc_ptr(block_alloc_ptr),
    .block_free_ptr(block_free_ptr),
    .node_free_valid(node_free_valid),
    .node_free_ready(node_free_ready),
    .node_alloc_valid(node_alloc_valid),
    .node_alloc_ready(node_alloc_ready),
    .node_alloc_ptr(node_alloc_ptr),
    .node_free_ptr(node_free_ptr),
    .array_free_valid(array_free_valid),
    .array_free_ready(array_free_ready),
    .array_alloc_valid(array_alloc_valid),
    .array_alloc_ready(array_alloc_ready),
    .array_alloc_ptr(array_alloc_ptr),
    .array_free_ptr(array_free_ptr),
    .free_blocks(reserve_free_blocks),
    .free_nodes(reserve_free_nodes),
    .free_arrays(reserve_free_arrays),
    .block_queue0({
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[7],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[6],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[5],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[4],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[3],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[2],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[1],
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.mem[0]
    }),
    .block_queue1({
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[7],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[6],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[5],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[4],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[3],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[2],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[1],
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.mem[0]
    }),
    .block_queue_rd({
      u_reserve.u_blocks.g_client[1].u_queue.g_flops.rd_ptr,
      u_reserve.u_blocks.g_client[0].u_queue.g_flops.rd_ptr
    }),
    .block_queue_wr({
      u_reserve.u_blocks.g_client[1].u_queue.wr_ptr, u_reserve.u_blocks.g_client[0].u_queue.wr_ptr
    }),
    .block_queue_count({
      u_reserve.u_blocks.g_client[1].u_queue.count, u_reserve.u_blocks.g_client[0].u_queue.count
    }),
    .block_queue_full({
      u_reserve.u_blocks.g_client[1].u_queue.full, u_reserve.u_blocks.g_client[0].u_queue.full
    }),
    .block_owed(u_reserve.block_owed),
    .node_queue0({
      u_reserve.u_nodes.g_client[0].u_queue.g_flops.mem[3],
      u_reserve.u_nodes.g_client[0].u_queue.g_flops.mem[2],
      u_reserve.u_nodes.g_client[0].u_queue.g_flops.mem[1],
      u_reserve.u_nodes.g_client[0].u_queue.g_flops.mem[0]
    }),
    .node_queue1({
      u_reserve.u_nodes.g_client[1].u_queue.g_flops.mem[3],
      u_reserve.u_nodes.g_client[1].u_queue.g_flops.mem[2],
      u_reserve.u_nodes.g_client[1].u_queue.g_flops.mem[1],
      u_reserve.u_nodes.g_client[1].u_queue.g_flops.mem[0]
    }),
    .node_queue_rd({
      u_reserve.u_nodes.g_client[1].u_queue.g_flops.rd_ptr,
      u_reserve.u_nodes.g_client[0].u_queue.g_flops.rd_ptr
    }),
    .node_queue_wr({
      u_reserve.u_nodes.g_client[1].u_queue.wr_ptr, u_reserve.u_nodes.g_client[0].u_queue.wr_ptr
    }),
    .node_queue_count({
      u_reserve.u_nodes.g_client[1].u_queue.count, u_reserve.u_nodes.g_client[0].u_queue.count
    }),
    .node_queue_full({
      u_reserve.u_nodes.g_client[1].u_queue.full, u_reserve.u_nodes.g_client[0].u_queue.full
    }),
    .node_owed(u_reserve.node_owed),
    .array_queue0({
      u_reserve.u_arrays.g_client[0].u_queue.g_flops.mem[1],
      u_reserve.u_arrays.g_client[0].u_queue.g_flops.mem[0]
    }),
    .array_queue1({
      u_reserve.u_arrays.g_client[1].u_queue.g_flops.mem[1],
      u_reserve.u_arrays.g_client[1].u_queue.g_flops.mem[0]
    }),
    .array_queue_rd({
      u_reserve.u_arrays.g_client[1].u_queue.g_flops.rd_ptr,
      u_reserve.u_arrays.g_client[0].u_queue.g_flops.rd_ptr
    }),
    .array_queue_wr({
      u_reserve.u_arrays.g_client[1].u_queue.wr_ptr, u_reserve.u_arrays.g_client[0].u_queue.wr_ptr
    }),
    .array_queue_count({
      u_reserve.u_arrays.g_client[1].u_queue.count, u_reserve.u_arrays.g_client[0].u_queue.count
    }),
    .array_queue_full({
      u_reserve.u_arrays.g_client[1].u_queue.full, u_reserve.u_arrays.g_client[0].u_queue.full
    }),
    .array_owed(u_reserve.array_owed),
    .skid_out_valid(u_free.out_valid),
    .skid_out_data(u_free.out_data),
    .skid_valid({
      u_free.g_port[3].u_skid.skid_valid,
      u_free.g_port[2].u_skid.skid_valid,
      u_free.g_port[1].u_skid.skid_valid,
      u_free.g_port[0].u_skid.skid_valid
    }),
    .skid_data({
      u_free.g_port[3].u_skid.skid_data,
      u_free.g_port[2].u_skid.skid_data,
      u_free.g_port[1].u_skid.skid_data,
      u_free.g_port[0].u_skid.skid_data
    }),
    .block_rd_valid(block_rd.req_valid),
    .block_rd_ready(block_rd.req_ready),
    .block_rsp_valid(block_rd.rsp_valid),
    .block_rsp_last(block_rd.rsp_last),
    .block_wr_valid(block_wr.req_valid),
    .block_wr_rsp_valid(block_wr.rsp_valid),
    .stack_rd_valid(seg_stack_rd.req_valid),
    .stack_rd_ready(seg_stack_rd.req_ready),
    .stack_rsp_valid(seg_stack_rd.rsp_valid),
    .stack_rsp_last(seg_stack_rd.rsp_last),
    .stack_wr_valid(seg_stack_wr.req_valid),
    .stack_wr_rsp_valid(seg_stack_wr.rsp_valid)
);
