module tb_cro_seg
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES,
    parameter int SEQ_BITS    = SEQ_W,
    parameter int LINES       = 32,
    parameter int READY_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_enable,
    input logic [BLOCK_PTR_W:0] cfg_pool_blocks,
    input logic [21:0] cfg_node_count,
    input logic [4:0] cfg_seg_array_log2,
    input mem_addr_t cfg_base_block_stack,
    input mem_addr_t cfg_base_node_stack,
    input mem_addr_t cfg_base_seg_stack,
    input mem_addr_t cfg_base_seg_array,
    input logic [BLOCK_PTR_W:0] cfg_dir_quota,
    input logic [BLOCK_PTR_W:0] cfg_low_watermark,
    input logic [BLOCK_PTR_W:0] cfg_high_watermark,
    // segment operations
    input logic op_valid,
    output logic op_ready,
    input seg_op_t op,
    output logic res_valid,
    output seg_res_t res,
    input logic count_valid,
    input seg_ptr_t count_seg_ptr,
    input logic [31:0] count_cut_count,
    output logic handle_valid,
    input logic handle_ready,
    output flow_id_t handle_id,
    // drain slots of both lanes
    output logic [LANES-1:0] pop_valid,
    input logic [LANES-1:0] pop_ready,
    output drain_t [LANES-1:0] pop,
    output logic [LANES-1:0] extend_valid,
    output flow_id_t [LANES-1:0] extend_flow_id,
    output logic [LANES-1:0] extend_dir,
    output seq_t [LANES-1:0] extend_stop,
    output logic [LANES-1:0] extend_end_of_stream,
    output logic [LANES-1:0] extend_abort,
    output logic [LANES-1:0] finish_valid,
    output flow_id_t [LANES-1:0] finish_flow_id,
    output logic [LANES-1:0] finish_dir,
    input logic [LANES-1:0] slot_free_valid,
    output logic [LANES-1:0] slot_free_ready,
    input free_kind_e [LANES-1:0] slot_free_kind,
    input block_ptr_t [LANES-1:0] slot_free_ptr,
    // plan table
    input logic plan_read_valid,
    input plan_t plan_read_plan,
    output plan_head_t plan_read_head,
    input logic item_read_valid,
    input item_index_t item_read_index,
    output plan_item_t item_read_data,
    input logic issued_valid,
    output logic issued_ready,
    input plan_t issued_plan,
    output logic [PLANS-1:0] plan_issued,
    output plan_seq_t plan_oldest,
    // datagram plans, taken at once because the bench has no store engine
    output logic gram_valid,
    output gram_job_t gram_job,
    // dram clients: segment arrays, block stack, array and node stacks
    output logic [2:0] rd_req_valid,
    input logic [2:0] rd_req_ready,
    output mem_addr_t [2:0] rd_req_addr,
    output mem_beats_t [2:0] rd_req_beats,
    output mem_tag_t [2:0] rd_req_tag,
    input logic [2:0] rd_rsp_valid,
    input data_t [2:0] rd_rsp_data,
    input mem_tag_t [2:0] rd_rsp_tag,
    input logic [2:0] rd_rsp_last,
    output logic [2:0] wr_req_valid,
    input logic [2:0] wr_req_ready,
    output mem_addr_t [2:0] wr_req_addr,
    output data_t [2:0] wr_req_data,
    output keep_t [2:0] wr_req_strb,
    output logic [2:0] wr_req_ack,
    output mem_tag_t [2:0] wr_req_tag,
    input logic [2:0] wr_rsp_valid,
    input mem_tag_t [2:0] wr_rsp_tag,
    // observation
    output logic track_valid,
    output flow_id_t track_flow_id,
    output logic track_dir,
    output logic [BLOCK_PTR_W:0] track_blocks,
    output logic seg_event_valid,
    output event_t seg_event_data,
    output logic buf_event_valid,
    output event_t buf_event_data,
    output logic [BLOCK_PTR_W:0] free_blocks,
    output logic [21:0] free_nodes,
    output logic [SEG_PTR_W:0] free_seg_arrays
);

  cfg_t cfg;
  logic pressure;

  logic      [PORTS-1:0] gram_port_valid;
  gram_job_t [PORTS-1:0] gram_port_job;

  cro_seg_if seg ();
  cro_buf_if seg_buf ();
  cro_buf_if frag_buf ();
  cro_free_if seg_free ();
  cro_free_if frag_free ();
  cro_free_if drain_free[LANES] ();
  cro_drain_if drain[LANES] ();
  cro_track_if track ();
  cro_mem_rd_if rd[3] ();
  cro_mem_wr_if wr[3] ();
  cro_event_if seg_event ();
  cro_event_if buf_event ();
  cro_stat_if #(.COUNT(cro_buf_pkg::BUF_STATS)) stat ();

  always_comb begin
    cfg                  = '0;
    cfg.enable           = cfg_enable;
    cfg.pool_blocks      = cfg_pool_blocks;
    cfg.node_count       = cfg_node_count;
    cfg.seg_array_log2   = cfg_seg_array_log2;
    cfg.base_block_stack = cfg_base_block_stack;
    cfg.base_node_stack  = cfg_base_node_stack;
    cfg.base_seg_stack   = cfg_base_seg_stack;
    cfg.base_seg_array   = cfg_base_seg_array;
    cfg.dir_quota_blocks = cfg_dir_quota;
    cfg.low_watermark    = cfg_low_watermark;
    cfg.high_watermark   = cfg_high_watermark;
  end

  cro_seg_ctrl #(
      .SEGMENTS(SEGMENTS),
      .SEQ_BITS   (SEQ_BITS),
      .LINES      (LINES),
      .READY_DEPTH(READY_DEPTH)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_seg_array (cfg.base_seg_array),
      .seg            (seg),
      .pool           (seg_buf),
      .free           (seg_free),
      .drain          (drain),
      .track          (track),
      .array_rd       (rd[0]),
      .array_wr       (wr[0]),
      .event_out      (seg_event),
      .plan_read_valid(plan_read_valid),
      .plan_read_plan (plan_read_plan),
      .plan_read_head (plan_read_head),
      .item_read_valid(item_read_valid),
      .item_read_index(item_read_index),
      .item_read_data (item_read_data),
      .issued_valid   (issued_valid),
      .issued_ready   (issued_ready),
      .issued_plan    (issued_plan),
      .plan_issued    (plan_issued),
      .plan_oldest    (plan_oldest),
      .gram_valid     (gram_port_valid),
      .gram_ready     ('1),
      .gram_job       (gram_port_job)
  );

  // jobs are pushed one a cycle and taken at once, so the two ports are never valid together
  assign gram_valid = |gram_port_valid;
  assign gram_job   = gram_port_valid[1] ? gram_port_job[1] : gram_port_job[0];

  cro_buf u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .seg_buf        (seg_buf),
      .frag_buf       (frag_buf),
      .seg_free       (seg_free),
      .frag_free      (frag_free),
      .drain_free     (drain_free),
      .block_rd       (rd[1]),
      .block_wr       (wr[1]),
      .seg_stack_rd   (rd[2]),
      .seg_stack_wr   (wr[2]),
      .event_out      (buf_event),
      .stat           (stat),
      .free_blocks    (free_blocks),
      .free_nodes     (free_nodes),
      .free_seg_arrays(free_seg_arrays),
      .pressure       (pressure)
  );

  // operations
  assign seg.op_valid        = op_valid;
  assign seg.op              = op;
  assign op_ready            = seg.op_ready;
  assign res_valid           = seg.res_valid;
  assign res                 = seg.res;
  assign seg.count_valid     = count_valid;
  assign seg.count_seg_ptr   = count_seg_ptr;
  assign seg.count_cut_count = count_cut_count;
  assign handle_valid        = seg.handle_valid;
  assign handle_id           = seg.handle_id;
  assign seg.handle_ready    = handle_ready;

  // the unit bench has no flow keys for the block-count reports
  assign seg.key             = '0;

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign pop_valid[l]            = drain[l].pop_valid;
    assign pop[l]                  = drain[l].pop;
    assign drain[l].pop_ready      = pop_ready[l];
    assign extend_valid[l]         = drain[l].extend_valid;
    assign extend_flow_id[l]       = drain[l].extend_flow_id;
    assign extend_dir[l]           = drain[l].extend_dir;
    assign extend_stop[l]          = drain[l].extend_stop;
    assign extend_end_of_stream[l] = drain[l].extend_end_of_stream;
    assign extend_abort[l]         = drain[l].extend_abort;
    assign finish_valid[l]         = drain[l].finish_valid;
    assign finish_flow_id[l]       = drain[l].finish_flow_id;
    assign finish_dir[l]           = drain[l].finish_dir;
    assign drain_free[l].valid     = slot_free_valid[l];
    assign drain_free[l].kind      = slot_free_kind[l];
    assign drain_free[l].ptr       = slot_free_ptr[l];
    assign slot_free_ready[l]      = drain_free[l].ready;
  end

  // dram
  for (genvar c = 0; c < 3; c++) begin : g_mem
    assign rd_req_valid[c]    = rd[c].req_valid;
    assign rd_req_addr[c]     = rd[c].req_addr;
    assign rd_req_beats[c]    = rd[c].req_beats;
    assign rd_req_tag[c]      = rd[c].req_tag;
    assign rd[c].req_ready    = rd_req_ready[c];
    assign rd[c].rsp_valid    = rd_rsp_valid[c];
    assign rd[c].rsp_data     = rd_rsp_data[c];
    assign rd[c].rsp_tag      = rd_rsp_tag[c];
    assign rd[c].rsp_last     = rd_rsp_last[c];
    assign wr_req_valid[c]    = wr[c].req_valid;
    assign wr_req_addr[c]     = wr[c].req_addr;
    assign wr_req_data[c]     = wr[c].req_data;
    assign wr_req_strb[c]     = wr[c].req_strb;
    assign wr_req_ack[c]      = wr[c].req_ack;
    assign wr_req_tag[c]      = wr[c].req_tag;
    assign wr[c].req_ready    = wr_req_ready[c];
    assign wr[c].rsp_valid    = wr_rsp_valid[c];
    assign wr[c].rsp_tag      = wr_rsp_tag[c];
  end

  // fragment side of the pool is idle
  assign frag_buf.reserve_valid      = 1'b0;
  assign frag_buf.reserve_blocks     = '0;
  assign frag_buf.reserve_nodes      = '0;
  assign frag_buf.reserve_array      = 1'b0;
  assign frag_buf.reserve_quota      = 1'b0;
  assign frag_buf.reserve_dir_blocks = '0;
  assign frag_buf.reserve_flow_id    = '0;
  assign frag_buf.reserve_dir        = 1'b0;
  assign frag_buf.reserve_seq        = '0;
  assign frag_buf.reserve_length     = '0;
  assign frag_buf.block_pop          = 1'b0;
  assign frag_buf.node_pop           = 1'b0;
  assign frag_buf.array_pop          = 1'b0;
  assign frag_free.valid             = 1'b0;
  assign frag_free.kind              = FREE_BLOCK;
  assign frag_free.ptr               = '0;

  // observation
  assign track_valid     = track.valid;
  assign track_flow_id   = track.flow_id;
  assign track_dir       = track.dir;
  assign track_blocks    = track.blocks;
  assign seg_event_valid = seg_event.valid;
  assign seg_event_data  = seg_event.event_data;
  assign buf_event_valid = buf_event.valid;
  assign buf_event_data  = buf_event.event_data;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic idle_sink;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  assign idle_sink = ^{frag_buf.reserve_ready, frag_buf.grant_valid, frag_buf.grant,
                       frag_buf.block_ptr, frag_buf.node_ptr, frag_buf.array_ptr,
                       frag_buf.pressure, frag_free.ready, stat.inc, stat.amount, pressure,
                       seg.delete_room, seg.data_room, seg.key_tag, track.keyed, track.key};

endmodule
