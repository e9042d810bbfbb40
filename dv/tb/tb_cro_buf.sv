module tb_cro_buf
  import cro_pkg::*;
#(
    parameter int BLOCK_W = BLOCK_PTR_W,
    parameter int NODE_W = NODE_PTR_W,
    parameter int ARRAY_W = SEG_PTR_W,
    parameter int BLOCK_CACHE = 512,
    parameter int BLOCK_REFILL = 192,
    parameter int BLOCK_SPILL = 384,
    parameter int SMALL_CACHE = 128,
    parameter int SMALL_REFILL = 32,
    parameter int SMALL_SPILL = 96,
    parameter int STAGE_BLOCKS = 96,
    parameter int STAGE_NODES = 8,
    parameter int STAGE_ARRAYS = 2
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
    input logic [BLOCK_PTR_W:0] cfg_dir_quota,
    input logic [BLOCK_PTR_W:0] cfg_low_watermark,
    input logic [BLOCK_PTR_W:0] cfg_high_watermark,
    input logic seg_reserve_valid,
    output logic seg_reserve_ready,
    input logic [RESERVE_BLOCKS_W-1:0] seg_reserve_blocks,
    input logic [RESERVE_NODES_W-1:0] seg_reserve_nodes,
    input logic seg_reserve_array,
    input logic seg_reserve_quota,
    input logic [BLOCK_PTR_W:0] seg_reserve_dir_blocks,
    input flow_id_t seg_reserve_flow_id,
    input logic seg_reserve_dir,
    input seq_t seg_reserve_seq,
    input frame_len_t seg_reserve_length,
    output logic seg_grant_valid,
    output reserve_e seg_grant,
    input logic seg_block_pop,
    output block_ptr_t seg_block_ptr,
    input logic seg_node_pop,
    output node_ptr_t seg_node_ptr,
    input logic seg_array_pop,
    output seg_ptr_t seg_array_ptr,
    output logic seg_pressure,
    input logic frag_reserve_valid,
    output logic frag_reserve_ready,
    input logic [RESERVE_BLOCKS_W-1:0] frag_reserve_blocks,
    input logic [RESERVE_NODES_W-1:0] frag_reserve_nodes,
    input logic frag_reserve_array,
    input logic frag_reserve_quota,
    input logic [BLOCK_PTR_W:0] frag_reserve_dir_blocks,
    input flow_id_t frag_reserve_flow_id,
    input logic frag_reserve_dir,
    input seq_t frag_reserve_seq,
    input frame_len_t frag_reserve_length,
    output logic frag_grant_valid,
    output reserve_e frag_grant,
    input logic frag_block_pop,
    output block_ptr_t frag_block_ptr,
    input logic frag_node_pop,
    output node_ptr_t frag_node_ptr,
    input logic frag_array_pop,
    output seg_ptr_t frag_array_ptr,
    output logic frag_pressure,
    input logic free0_valid,
    output logic free0_ready,
    input free_kind_e free0_kind,
    input block_ptr_t free0_ptr,
    input logic free1_valid,
    output logic free1_ready,
    input free_kind_e free1_kind,
    input block_ptr_t free1_ptr,
    input logic free2_valid,
    output logic free2_ready,
    input free_kind_e free2_kind,
    input block_ptr_t free2_ptr,
    input logic free3_valid,
    output logic free3_ready,
    input free_kind_e free3_kind,
    input block_ptr_t free3_ptr,
    output logic block_rd_req_valid,
    input logic block_rd_req_ready,
    output mem_addr_t block_rd_req_addr,
    output mem_beats_t block_rd_req_beats,
    output mem_tag_t block_rd_req_tag,
    input logic block_rd_rsp_valid,
    input data_t block_rd_rsp_data,
    input mem_tag_t block_rd_rsp_tag,
    input logic block_rd_rsp_last,
    output logic block_wr_req_valid,
    input logic block_wr_req_ready,
    output mem_addr_t block_wr_req_addr,
    output data_t block_wr_req_data,
    output keep_t block_wr_req_strb,
    output logic block_wr_req_ack,
    output mem_tag_t block_wr_req_tag,
    input logic block_wr_rsp_valid,
    input mem_tag_t block_wr_rsp_tag,
    output logic stack_rd_req_valid,
    input logic stack_rd_req_ready,
    output mem_addr_t stack_rd_req_addr,
    output mem_beats_t stack_rd_req_beats,
    output mem_tag_t stack_rd_req_tag,
    input logic stack_rd_rsp_valid,
    input data_t stack_rd_rsp_data,
    input mem_tag_t stack_rd_rsp_tag,
    input logic stack_rd_rsp_last,
    output logic stack_wr_req_valid,
    input logic stack_wr_req_ready,
    output mem_addr_t stack_wr_req_addr,
    output data_t stack_wr_req_data,
    output keep_t stack_wr_req_strb,
    output logic stack_wr_req_ack,
    output mem_tag_t stack_wr_req_tag,
    input logic stack_wr_rsp_valid,
    input mem_tag_t stack_wr_rsp_tag,
    output logic event_valid,
    output event_t event_data,
    output logic [cro_buf_pkg::BUF_STATS-1:0] stat_inc,
    output logic [cro_buf_pkg::BUF_STATS-1:0][15:0] stat_amount,
    output logic [BLOCK_PTR_W:0] free_blocks,
    output logic [21:0] free_nodes,
    output logic [SEG_PTR_W:0] free_seg_arrays,
    output logic pressure
);

  cfg_t cfg;

  cro_buf_if seg_buf ();
  cro_buf_if frag_buf ();
  cro_free_if seg_free ();
  cro_free_if frag_free ();
  cro_free_if drain_free[LANES] ();
  cro_mem_rd_if block_rd ();
  cro_mem_wr_if block_wr ();
  cro_mem_rd_if seg_stack_rd ();
  cro_mem_wr_if seg_stack_wr ();
  cro_event_if event_out ();
  cro_stat_if #(.COUNT(cro_buf_pkg::BUF_STATS)) stat ();

  // configuration fields the pool reads, the rest zero
  always_comb begin
    cfg                  = '0;
    cfg.enable           = cfg_enable;
    cfg.pool_blocks      = cfg_pool_blocks;
    cfg.node_count       = cfg_node_count;
    cfg.seg_array_log2   = cfg_seg_array_log2;
    cfg.base_block_stack = cfg_base_block_stack;
    cfg.base_node_stack  = cfg_base_node_stack;
    cfg.base_seg_stack   = cfg_base_seg_stack;
    cfg.dir_quota_blocks = cfg_dir_quota;
    cfg.low_watermark    = cfg_low_watermark;
    cfg.high_watermark   = cfg_high_watermark;
  end

  // seg client
  assign seg_buf.reserve_valid = seg_reserve_valid;
  assign seg_buf.reserve_blocks = seg_reserve_blocks;
  assign seg_buf.reserve_nodes = seg_reserve_nodes;
  assign seg_buf.reserve_array = seg_reserve_array;
  assign seg_buf.reserve_quota = seg_reserve_quota;
  assign seg_buf.reserve_dir_blocks = seg_reserve_dir_blocks;
  assign seg_buf.reserve_flow_id = seg_reserve_flow_id;
  assign seg_buf.reserve_dir = seg_reserve_dir;
  assign seg_buf.reserve_seq = seg_reserve_seq;
  assign seg_buf.reserve_length = seg_reserve_length;
  assign seg_buf.block_pop = seg_block_pop;
  assign seg_buf.node_pop = seg_node_pop;
  assign seg_buf.array_pop = seg_array_pop;
  assign seg_reserve_ready = seg_buf.reserve_ready;
  assign seg_grant_valid = seg_buf.grant_valid;
  assign seg_grant = seg_buf.grant;
  assign seg_block_ptr = seg_buf.block_ptr;
  assign seg_node_ptr = seg_buf.node_ptr;
  assign seg_array_ptr = seg_buf.array_ptr;
  assign seg_pressure = seg_buf.pressure;

  // frag client
  assign frag_buf.reserve_valid = frag_reserve_valid;
  assign frag_buf.reserve_blocks = frag_reserve_blocks;
  assign frag_buf.reserve_nodes = frag_reserve_nodes;
  assign frag_buf.reserve_array = frag_reserve_array;
  assign frag_buf.reserve_quota = frag_reserve_quota;
  assign frag_buf.reserve_dir_blocks = frag_reserve_dir_blocks;
  assign frag_buf.reserve_flow_id = frag_reserve_flow_id;
  assign frag_buf.reserve_dir = frag_reserve_dir;
  assign frag_buf.reserve_seq = frag_reserve_seq;
  assign frag_buf.reserve_length = frag_reserve_length;
  assign frag_buf.block_pop = frag_block_pop;
  assign frag_buf.node_pop = frag_node_pop;
  assign frag_buf.array_pop = frag_array_pop;
  assign frag_reserve_ready = frag_buf.reserve_ready;
  assign frag_grant_valid = frag_buf.grant_valid;
  assign frag_grant = frag_buf.grant;
  assign frag_block_ptr = frag_buf.block_ptr;
  assign frag_node_ptr = frag_buf.node_ptr;
  assign frag_array_ptr = frag_buf.array_ptr;
  assign frag_pressure = frag_buf.pressure;

  // free ports
  assign seg_free.valid = free0_valid;
  assign seg_free.kind = free0_kind;
  assign seg_free.ptr = free0_ptr;
  assign free0_ready = seg_free.ready;
  assign frag_free.valid = free1_valid;
  assign frag_free.kind = free1_kind;
  assign frag_free.ptr = free1_ptr;
  assign free1_ready = frag_free.ready;
  assign drain_free[0].valid = free2_valid;
  assign drain_free[0].kind = free2_kind;
  assign drain_free[0].ptr = free2_ptr;
  assign free2_ready = drain_free[0].ready;
  assign drain_free[1].valid = free3_valid;
  assign drain_free[1].kind = free3_kind;
  assign drain_free[1].ptr = free3_ptr;
  assign free3_ready = drain_free[1].ready;

  // block stack dram client
  assign block_rd_req_valid = block_rd.req_valid;
  assign block_rd_req_addr = block_rd.req_addr;
  assign block_rd_req_beats = block_rd.req_beats;
  assign block_rd_req_tag = block_rd.req_tag;
  assign block_rd.req_ready = block_rd_req_ready;
  assign block_rd.rsp_valid = block_rd_rsp_valid;
  assign block_rd.rsp_data = block_rd_rsp_data;
  assign block_rd.rsp_tag = block_rd_rsp_tag;
  assign block_rd.rsp_last = block_rd_rsp_last;
  assign block_wr_req_valid = block_wr.req_valid;
  assign block_wr_req_addr = block_wr.req_addr;
  assign block_wr_req_data = block_wr.req_data;
  assign block_wr_req_strb = block_wr.req_strb;
  assign block_wr_req_ack = block_wr.req_ack;
  assign block_wr_req_tag = block_wr.req_tag;
  assign block_wr.req_ready = block_wr_req_ready;
  assign block_wr.rsp_valid = block_wr_rsp_valid;
  assign block_wr.rsp_tag = block_wr_rsp_tag;

  // segment stack dram client
  assign stack_rd_req_valid = seg_stack_rd.req_valid;
  assign stack_rd_req_addr = seg_stack_rd.req_addr;
  assign stack_rd_req_beats = seg_stack_rd.req_beats;
  assign stack_rd_req_tag = seg_stack_rd.req_tag;
  assign seg_stack_rd.req_ready = stack_rd_req_ready;
  assign seg_stack_rd.rsp_valid = stack_rd_rsp_valid;
  assign seg_stack_rd.rsp_data = stack_rd_rsp_data;
  assign seg_stack_rd.rsp_tag = stack_rd_rsp_tag;
  assign seg_stack_rd.rsp_last = stack_rd_rsp_last;
  assign stack_wr_req_valid = seg_stack_wr.req_valid;
  assign stack_wr_req_addr = seg_stack_wr.req_addr;
  assign stack_wr_req_data = seg_stack_wr.req_data;
  assign stack_wr_req_strb = seg_stack_wr.req_strb;
  assign stack_wr_req_ack = seg_stack_wr.req_ack;
  assign stack_wr_req_tag = seg_stack_wr.req_tag;
  assign seg_stack_wr.req_ready = stack_wr_req_ready;
  assign seg_stack_wr.rsp_valid = stack_wr_rsp_valid;
  assign seg_stack_wr.rsp_tag = stack_wr_rsp_tag;

  assign event_valid = event_out.valid;
  assign event_data  = event_out.event_data;
  assign stat_inc    = stat.inc;

  assign stat_amount = stat.amount;

  cro_buf #(
      .BLOCK_W(BLOCK_W),
      .NODE_W(NODE_W),
      .ARRAY_W(ARRAY_W),
      .BLOCK_CACHE(BLOCK_CACHE),
      .BLOCK_REFILL(BLOCK_REFILL),
      .BLOCK_SPILL(BLOCK_SPILL),
      .SMALL_CACHE(SMALL_CACHE),
      .SMALL_REFILL(SMALL_REFILL),
      .SMALL_SPILL(SMALL_SPILL),
      .STAGE_BLOCKS(STAGE_BLOCKS),
      .STAGE_NODES(STAGE_NODES),
      .STAGE_ARRAYS(STAGE_ARRAYS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .seg_buf(seg_buf),
      .frag_buf(frag_buf),
      .seg_free(seg_free),
      .frag_free(frag_free),
      .drain_free(drain_free),
      .block_rd(block_rd),
      .block_wr(block_wr),
      .seg_stack_rd(seg_stack_rd),
      .seg_stack_wr(seg_stack_wr),
      .event_out(event_out),
      .stat(stat),
      .free_blocks(free_blocks),
      .free_nodes(free_nodes),
      .free_seg_arrays(free_seg_arrays),
      .pressure(pressure)
  );

endmodule
