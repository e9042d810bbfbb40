module cro_buf_reserve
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
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic open,

    cro_buf_if.pool seg_buf,
    cro_buf_if.pool frag_buf,

    // free numbers of each stack
    input  logic               block_alloc_valid,
    output logic               block_alloc_ready,
    input  logic [BLOCK_W-1:0] block_alloc_ptr,
    input  logic               node_alloc_valid,
    output logic               node_alloc_ready,
    input  logic [ NODE_W-1:0] node_alloc_ptr,
    input  logic               array_alloc_valid,
    output logic               array_alloc_ready,
    input  logic [ARRAY_W-1:0] array_alloc_ptr,

    // numbers returned to each stack
    input logic block_freed,
    input logic node_freed,
    input logic array_freed,

    output logic [BLOCK_W:0] free_blocks,
    output logic [ NODE_W:0] free_nodes,
    output logic [ARRAY_W:0] free_arrays,
    output logic             pressure,

    cro_event_if.source event_out,
    cro_stat_if.source  stat
);

  localparam int BLOCKS_COUNT_W = $clog2(STAGE_BLOCKS + 1);
  localparam int NODES_COUNT_W = $clog2(STAGE_NODES + 1);
  localparam int ARRAYS_COUNT_W = $clog2(STAGE_ARRAYS + 1);
  localparam int QUOTA_W = BLOCK_PTR_W + 2;
  localparam int ANSWERS = 2;

  if (STAGE_BLOCKS < 1 || STAGE_NODES < 1 || STAGE_ARRAYS < 1) begin : g_stage
    $error("cro_buf_reserve: every staging queue needs an entry");
  end

  typedef struct packed {
    logic [RESERVE_BLOCKS_W-1:0] blocks;
    logic [RESERVE_NODES_W-1:0]  nodes;
    logic                        array;
    logic                        quota;
    logic [QUOTA_W-1:0]          quota_sum;
    flow_id_t                    flow_id;
    logic                        dir;
    seq_t                        seq;
    frame_len_t                  length;
  } request_t;

  // client side, unpacked from the interfaces
  logic     [RESERVERS-1:0]              reserve_valid;
  logic     [RESERVERS-1:0]              reserve_ready;
  request_t [RESERVERS-1:0]              incoming;
  logic     [RESERVERS-1:0]              block_pop;
  logic     [RESERVERS-1:0]              node_pop;
  logic     [RESERVERS-1:0]              array_pop;
  logic     [RESERVERS-1:0][BLOCK_W-1:0] block_ptr;
  logic     [RESERVERS-1:0][ NODE_W-1:0] node_ptr;
  logic     [RESERVERS-1:0][ARRAY_W-1:0] array_ptr;

  // held requests and answers, oldest answer first
  typedef struct packed {
    reserve_e                  outcome;
    logic [BLOCKS_COUNT_W-1:0] blocks;
    logic [NODES_COUNT_W-1:0]  nodes;
    logic [ARRAYS_COUNT_W-1:0] array;
  } answer_t;

  logic     [RESERVERS-1:0]                     held_valid;
  request_t [RESERVERS-1:0]                     held;
  logic     [RESERVERS-1:0][       ANSWERS-1:0] answer_valid;
  answer_t  [RESERVERS-1:0][       ANSWERS-1:0] answer;
  answer_t  [RESERVERS-1:0]                     decided;
  answer_t  [RESERVERS-1:0]                     behind;
  logic     [RESERVERS-1:0]                     head_ready;
  logic     [RESERVERS-1:0]                     head_pop;
  logic     [RESERVERS-1:0]                     grant_valid;
  reserve_e [RESERVERS-1:0]                     grant;

  // staging
  logic     [RESERVERS-1:0]                     owe;
  logic     [RESERVERS-1:0][BLOCKS_COUNT_W-1:0] block_owe;
  logic     [RESERVERS-1:0][ NODES_COUNT_W-1:0] node_owe;
  logic     [RESERVERS-1:0][ARRAYS_COUNT_W-1:0] array_owe;
  logic     [RESERVERS-1:0][BLOCKS_COUNT_W-1:0] block_owed;
  logic     [RESERVERS-1:0][ NODES_COUNT_W-1:0] node_owed;
  logic     [RESERVERS-1:0][ARRAYS_COUNT_W-1:0] array_owed;
  logic     [RESERVERS-1:0][BLOCKS_COUNT_W-1:0] block_held;
  logic     [RESERVERS-1:0][ NODES_COUNT_W-1:0] node_held;
  logic     [RESERVERS-1:0][ARRAYS_COUNT_W-1:0] array_held;

  // decision
  logic     [RESERVERS-1:0]                     room;
  logic     [RESERVERS-1:0]                     quota_fail;
  logic     [RESERVERS-1:0]                     blocks_short;
  logic     [RESERVERS-1:0]                     nodes_short;
  logic     [RESERVERS-1:0]                     arrays_short;
  reserve_e [RESERVERS-1:0]                     outcome;
  logic     [RESERVERS-1:0]                     candidate;
  logic     [RESERVERS-1:0]                     decide;
  logic                                         turn;
  logic                                         take;
  logic                                         granted;
  /* verilator lint_off UNUSEDSIGNAL */
  request_t                                     chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  reserve_e                                     chosen_outcome;
  logic                                         chosen_client;

  // free counts and events
  logic     [    BLOCK_W:0]                     block_take;
  logic     [     NODE_W:0]                     node_take;
  logic     [    ARRAY_W:0]                     array_take;
  logic                                         armed_blocks;
  logic                                         armed_nodes;
  logic                                         armed_arrays;

  // cro_seg
  assign reserve_valid[RESERVER_SEG] = seg_buf.reserve_valid;
  assign incoming[RESERVER_SEG].blocks = seg_buf.reserve_blocks;
  assign incoming[RESERVER_SEG].nodes = seg_buf.reserve_nodes;
  assign incoming[RESERVER_SEG].array = seg_buf.reserve_array;
  assign incoming[RESERVER_SEG].quota = seg_buf.reserve_quota;
  assign incoming[RESERVER_SEG].quota_sum     = QUOTA_W'(seg_buf.reserve_dir_blocks) +
        QUOTA_W'(seg_buf.reserve_blocks);
  assign incoming[RESERVER_SEG].flow_id = seg_buf.reserve_flow_id;
  assign incoming[RESERVER_SEG].dir = seg_buf.reserve_dir;
  assign incoming[RESERVER_SEG].seq = seg_buf.reserve_seq;
  assign incoming[RESERVER_SEG].length = seg_buf.reserve_length;
  assign block_pop[RESERVER_SEG] = seg_buf.block_pop;
  assign node_pop[RESERVER_SEG] = seg_buf.node_pop;
  assign array_pop[RESERVER_SEG] = seg_buf.array_pop;
  assign seg_buf.reserve_ready = reserve_ready[RESERVER_SEG];
  assign seg_buf.grant_valid = grant_valid[RESERVER_SEG];
  assign seg_buf.grant = grant[RESERVER_SEG];
  assign seg_buf.block_ptr = block_ptr_t'(block_ptr[RESERVER_SEG]);
  assign seg_buf.node_ptr = node_ptr_t'(node_ptr[RESERVER_SEG]);
  assign seg_buf.array_ptr = seg_ptr_t'(array_ptr[RESERVER_SEG]);
  assign seg_buf.pressure = pressure;

  // cro_frag
  assign reserve_valid[RESERVER_FRAG] = frag_buf.reserve_valid;
  assign incoming[RESERVER_FRAG].blocks = frag_buf.reserve_blocks;
  assign incoming[RESERVER_FRAG].nodes = frag_buf.reserve_nodes;
  assign incoming[RESERVER_FRAG].array = frag_buf.reserve_array;
  assign incoming[RESERVER_FRAG].quota = frag_buf.reserve_quota;
  assign incoming[RESERVER_FRAG].quota_sum     = QUOTA_W'(frag_buf.reserve_dir_blocks) +
        QUOTA_W'(frag_buf.reserve_blocks);
  assign incoming[RESERVER_FRAG].flow_id = frag_buf.reserve_flow_id;
  assign incoming[RESERVER_FRAG].dir = frag_buf.reserve_dir;
  assign incoming[RESERVER_FRAG].seq = frag_buf.reserve_seq;
  assign incoming[RESERVER_FRAG].length = frag_buf.reserve_length;
  assign block_pop[RESERVER_FRAG] = frag_buf.block_pop;
  assign node_pop[RESERVER_FRAG] = frag_buf.node_pop;
  assign array_pop[RESERVER_FRAG] = frag_buf.array_pop;
  assign frag_buf.reserve_ready = reserve_ready[RESERVER_FRAG];
  assign frag_buf.grant_valid = grant_valid[RESERVER_FRAG];
  assign frag_buf.grant = grant[RESERVER_FRAG];
  assign frag_buf.block_ptr = block_ptr_t'(block_ptr[RESERVER_FRAG]);
  assign frag_buf.node_ptr = node_ptr_t'(node_ptr[RESERVER_FRAG]);
  assign frag_buf.array_ptr = seg_ptr_t'(array_ptr[RESERVER_FRAG]);
  assign frag_buf.pressure = pressure;

  // one request waits for its decision, and two decided ones for their answers
  assign reserve_ready = (rst_n && open) ? ~held_valid : '0;

  always_ff @(posedge clk) begin
    for (int c = 0; c < RESERVERS; c++) begin
      if (reserve_valid[c] && reserve_ready[c]) begin
        held[c] <= incoming[c];
      end
    end
  end

  // first failing reason of each held request
  for (genvar c = 0; c < RESERVERS; c++) begin : g_check
    assign room[c] = (BLOCKS_COUNT_W + 1)'(block_held[c]) + (BLOCKS_COUNT_W + 1)'(held[c].blocks)
        <= (BLOCKS_COUNT_W + 1)'(unsigned'(STAGE_BLOCKS)) &&
        (NODES_COUNT_W + 1)'(node_held[c]) + (NODES_COUNT_W + 1)'(held[c].nodes)
        <= (NODES_COUNT_W + 1)'(unsigned'(STAGE_NODES)) &&
        (ARRAYS_COUNT_W + 1)'(array_held[c]) + (ARRAYS_COUNT_W + 1)'(held[c].array)
        <= (ARRAYS_COUNT_W + 1)'(unsigned'(STAGE_ARRAYS));

    assign quota_fail[c] = held[c].quota && (held[c].quota_sum > QUOTA_W'(cfg.dir_quota_blocks));
    assign blocks_short[c] = free_blocks < (BLOCK_W + 1)'(held[c].blocks);
    assign nodes_short[c] = free_nodes < (NODE_W + 1)'(held[c].nodes);
    assign arrays_short[c] = free_arrays < (ARRAY_W + 1)'(held[c].array);

    always_comb begin
      if (quota_fail[c]) begin
        outcome[c] = RESERVE_QUOTA;
      end else if (blocks_short[c]) begin
        outcome[c] = RESERVE_POOL_EMPTY;
      end else if (nodes_short[c]) begin
        outcome[c] = RESERVE_NODES_EMPTY;
      end else if (arrays_short[c]) begin
        outcome[c] = RESERVE_ARRAYS_EMPTY;
      end else begin
        outcome[c] = RESERVE_OK;
      end
    end
  end

  // one decision a cycle, clients alternating
  for (genvar c = 0; c < RESERVERS; c++) begin : g_candidate
    assign candidate[c] = held_valid[c] && room[c] && !answer_valid[c][ANSWERS-1];
  end

  assign chosen_client  = (candidate[0] && candidate[1]) ? turn : candidate[1];
  assign take           = candidate != '0;
  assign chosen         = held[chosen_client];
  assign chosen_outcome = outcome[chosen_client];
  assign granted        = take && (chosen_outcome == RESERVE_OK);

  for (genvar c = 0; c < RESERVERS; c++) begin : g_decide
    assign decide[c]    = take && (chosen_client == (c != 0));
    assign owe[c]       = decide[c] && granted;
    assign block_owe[c] = BLOCKS_COUNT_W'(held[c].blocks);
    assign node_owe[c]  = NODES_COUNT_W'(held[c].nodes);
    assign array_owe[c] = ARRAYS_COUNT_W'(held[c].array);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn       <= 1'b0;
      held_valid <= '0;
    end else begin
      if (take) begin
        turn <= !chosen_client;
      end
      for (int c = 0; c < RESERVERS; c++) begin
        if (reserve_valid[c] && reserve_ready[c]) begin
          held_valid[c] <= 1'b1;
        end else if (decide[c]) begin
          held_valid[c] <= 1'b0;
        end
      end
    end
  end

  // an answer leaves once its numbers sit in the staging queue, which fills in decision order
  for (genvar c = 0; c < RESERVERS; c++) begin : g_answer
    assign decided[c].outcome = chosen_outcome;
    assign decided[c].blocks = granted ? block_owe[c] : '0;
    assign decided[c].nodes = granted ? node_owe[c] : '0;
    assign decided[c].array = granted ? array_owe[c] : '0;

    assign behind[c] = answer_valid[c][1] ? answer[c][1] : '0;
    assign head_ready[c] = (answer[c][0].outcome != RESERVE_OK) ||
        ((block_owed[c] <= behind[c].blocks) && (node_owed[c] <= behind[c].nodes) &&
         (array_owed[c] <= behind[c].array));
    assign head_pop[c] = answer_valid[c][0] && head_ready[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answer_valid[c] <= '0;
        grant_valid[c]  <= 1'b0;
      end else begin
        grant_valid[c] <= head_pop[c];
        if (head_pop[c]) begin
          answer_valid[c] <= {1'b0, answer_valid[c][1]};
        end
        if (decide[c]) begin
          if (head_pop[c] ? !answer_valid[c][1] : !answer_valid[c][0]) begin
            answer_valid[c][0] <= 1'b1;
          end else begin
            answer_valid[c][1] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (head_pop[c]) begin
        answer[c][0] <= answer[c][1];
        grant[c]     <= answer[c][0].outcome;
      end
      if (decide[c]) begin
        if (head_pop[c] ? !answer_valid[c][1] : !answer_valid[c][0]) begin
          answer[c][0] <= decided[c];
        end else begin
          answer[c][1] <= decided[c];
        end
      end
    end
  end

  // staging queues
  cro_buf_stage #(
      .PTR_W(BLOCK_W),
      .DEPTH(STAGE_BLOCKS)
  ) u_blocks (
      .clk        (clk),
      .rst_n      (rst_n),
      .owe_valid  (owe),
      .owe_count  (block_owe),
      .owed       (block_owed),
      .held       (block_held),
      .alloc_valid(block_alloc_valid),
      .alloc_ready(block_alloc_ready),
      .alloc_ptr  (block_alloc_ptr),
      .pop        (block_pop),
      .ptr        (block_ptr)
  );

  cro_buf_stage #(
      .PTR_W(NODE_W),
      .DEPTH(STAGE_NODES)
  ) u_nodes (
      .clk        (clk),
      .rst_n      (rst_n),
      .owe_valid  (owe),
      .owe_count  (node_owe),
      .owed       (node_owed),
      .held       (node_held),
      .alloc_valid(node_alloc_valid),
      .alloc_ready(node_alloc_ready),
      .alloc_ptr  (node_alloc_ptr),
      .pop        (node_pop),
      .ptr        (node_ptr)
  );

  cro_buf_stage #(
      .PTR_W(ARRAY_W),
      .DEPTH(STAGE_ARRAYS)
  ) u_arrays (
      .clk        (clk),
      .rst_n      (rst_n),
      .owe_valid  (owe),
      .owe_count  (array_owe),
      .owed       (array_owed),
      .held       (array_held),
      .alloc_valid(array_alloc_valid),
      .alloc_ready(array_alloc_ready),
      .alloc_ptr  (array_alloc_ptr),
      .pop        (array_pop),
      .ptr        (array_ptr)
  );

  // free counts net of reservations
  assign block_take = granted ? (BLOCK_W + 1)'(chosen.blocks) : '0;
  assign node_take  = granted ? (NODE_W + 1)'(chosen.nodes) : '0;
  assign array_take = granted ? (ARRAY_W + 1)'(chosen.array) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !open) begin
      free_blocks <= cfg.pool_blocks[BLOCK_W:0];
      free_nodes  <= cfg.node_count[NODE_W:0];
      free_arrays <= (ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2;
    end else begin
      free_blocks <= free_blocks + (BLOCK_W + 1)'(block_freed) - block_take;
      free_nodes  <= free_nodes + (NODE_W + 1)'(node_freed) - node_take;
      free_arrays <= free_arrays + (ARRAY_W + 1)'(array_freed) - array_take;
    end
  end

  // pressure: each gauge between its low and high mark, any gauge low raises it
  logic [ NODE_W:0] node_low;
  logic [ NODE_W:0] node_high;
  logic [ARRAY_W:0] array_low;
  logic [ARRAY_W:0] array_high;
  logic             block_pressure;
  logic             node_pressure;
  logic             array_pressure;

  assign node_low   = cfg.node_count[NODE_W:0] >> MARK_LOW_SHIFT;
  assign node_high  = cfg.node_count[NODE_W:0] >> MARK_HIGH_SHIFT;
  assign array_low  = ((ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2) >> MARK_LOW_SHIFT;
  assign array_high = ((ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2) >> MARK_HIGH_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_pressure <= 1'b0;
    end else if (free_blocks < cfg.low_watermark[BLOCK_W:0]) begin
      block_pressure <= 1'b1;
    end else if (free_blocks > cfg.high_watermark[BLOCK_W:0]) begin
      block_pressure <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_pressure <= 1'b0;
    end else if (free_nodes < node_low) begin
      node_pressure <= 1'b1;
    end else if (free_nodes > node_high) begin
      node_pressure <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      array_pressure <= 1'b0;
    end else if (free_arrays < array_low) begin
      array_pressure <= 1'b1;
    end else if (free_arrays > array_high) begin
      array_pressure <= 1'b0;
    end
  end

  assign pressure = block_pressure || node_pressure || array_pressure;

  // one event each time a resource runs out, armed again by its next grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_blocks    <= 1'b1;
      armed_nodes     <= 1'b1;
      armed_arrays    <= 1'b1;
      event_out.valid <= 1'b0;
      stat.inc        <= '0;
    end else begin
      event_out.valid <= 1'b0;
      stat.inc        <= '0;
      if (take) begin
        stat.inc[BUF_STAT_QUOTA]        <= chosen_outcome == RESERVE_QUOTA;
        stat.inc[BUF_STAT_POOL_EMPTY]   <= chosen_outcome == RESERVE_POOL_EMPTY;
        stat.inc[BUF_STAT_NODES_EMPTY]  <= chosen_outcome == RESERVE_NODES_EMPTY;
        stat.inc[BUF_STAT_ARRAYS_EMPTY] <= chosen_outcome == RESERVE_ARRAYS_EMPTY;
        case (chosen_outcome)
          RESERVE_POOL_EMPTY: begin
            event_out.valid <= armed_blocks;
            armed_blocks    <= 1'b0;
          end
          RESERVE_NODES_EMPTY: begin
            event_out.valid <= armed_nodes;
            armed_nodes     <= 1'b0;
          end
          RESERVE_ARRAYS_EMPTY: begin
            event_out.valid <= armed_arrays;
            armed_arrays    <= 1'b0;
          end
          RESERVE_QUOTA: begin
          end
          RESERVE_OK: begin
            armed_blocks <= armed_blocks || (chosen.blocks != '0);
            armed_nodes  <= armed_nodes || (chosen.nodes != '0);
            armed_arrays <= armed_arrays || chosen.array;
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      event_out.event_data.kind    <= (chosen_outcome == RESERVE_ARRAYS_EMPTY) ?
          EVENT_SEG_ARRAYS_EMPTY : EVENT_POOL_EMPTY;
      event_out.event_data.flow_id <= chosen.flow_id;
      event_out.event_data.dir <= chosen.dir;
      event_out.event_data.seq <= chosen.seq;
      if (chosen_outcome == RESERVE_ARRAYS_EMPTY) begin
        event_out.event_data.detail <= EVENT_DETAIL_W'(chosen.length);
      end else if (chosen_outcome == RESERVE_NODES_EMPTY) begin
        event_out.event_data.detail <= EVENT_DETAIL_W'(POOL_DETAIL_NODES);
      end else begin
        event_out.event_data.detail <= EVENT_DETAIL_W'(POOL_DETAIL_BLOCKS);
      end
    end
  end

  for (genvar i = 0; i < BUF_STATS; i++) begin : g_amount
    assign stat.amount[i] = 16'd1;
  end

endmodule
