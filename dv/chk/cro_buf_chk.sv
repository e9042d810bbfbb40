module cro_buf_chk
  import cro_pkg::*;
#(
    parameter  int BLOCK_W      = BLOCK_PTR_W,
    parameter  int NODE_W       = NODE_PTR_W,
    parameter  int ARRAY_W      = SEG_PTR_W,
    parameter  int STAGE_BLOCKS = 96,
    parameter  int STAGE_NODES  = 8,
    parameter  int STAGE_ARRAYS = 2,
    localparam int BLOCKS_W     = $clog2(STAGE_BLOCKS + 1),
    localparam int NODES_W      = $clog2(STAGE_NODES + 1),
    localparam int ARRAYS_W     = $clog2(STAGE_ARRAYS + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                open,
    input logic                                init,
    input logic      [BLOCK_W:0]               reserve_free_blocks,
    input logic      [ NODE_W:0]               reserve_free_nodes,
    input logic      [ARRAY_W:0]               reserve_free_arrays,
    input logic      [BLOCK_W:0]               block_stack_count,
    input logic      [ NODE_W:0]               node_stack_count,
    input logic      [ARRAY_W:0]               array_stack_count,
    input logic      [      1:0][BLOCKS_W-1:0] block_owed,
    input logic      [      1:0][ NODES_W-1:0] node_owed,
    input logic      [      1:0][ARRAYS_W-1:0] array_owed,
    input logic                                stack_rd_valid,
    input logic                                stack_rd_ready,
    input mem_addr_t                           stack_rd_addr,
    input mem_tag_t                            stack_rd_tag,
    input logic                                stack_wr_valid,
    input logic                                stack_wr_ready,
    input mem_addr_t                           stack_wr_addr,
    input data_t                               stack_wr_data
);

  // the pool opens once, with the stacks loaded in the same cycle
  a_init_once :
  assert property (@(posedge clk) disable iff (!rst_n) init |=> open && !init);

  // free counts are the stack levels less the numbers owed to the staging queues
  a_blocks_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> reserve_free_blocks ==
      block_stack_count - (BLOCK_W + 1)'(block_owed[0]) - (BLOCK_W + 1)'(block_owed[1]));
  a_nodes_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> reserve_free_nodes ==
      node_stack_count - (NODE_W + 1)'(node_owed[0]) - (NODE_W + 1)'(node_owed[1]));
  a_arrays_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> reserve_free_arrays ==
      array_stack_count - (ARRAY_W + 1)'(array_owed[0]) - (ARRAY_W + 1)'(array_owed[1]));

  // the shared stack client keeps a waiting request stable
  a_stack_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stack_rd_valid && !stack_rd_ready |=> stack_rd_valid && $stable(
      stack_rd_addr
  ) && $stable(
      stack_rd_tag
  ));
  a_stack_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stack_wr_valid && !stack_wr_ready |=> stack_wr_valid && $stable(
      stack_wr_addr
  ) && $stable(
      stack_wr_data
  ));

endmodule

bind cro_buf cro_buf_chk #(
    .BLOCK_W     (BLOCK_W),
    .NODE_W      (NODE_W),
    .ARRAY_W     (ARRAY_W),
    .STAGE_BLOCKS(STAGE_BLOCKS),
    .STAGE_NODES (STAGE_NODES),
    .STAGE_ARRAYS(STAGE_ARRAYS)
) u_cro_buf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .open               (open),
    .init               (init),
    .reserve_free_blocks(reserve_free_blocks),
    .reserve_free_nodes (reserve_free_nodes),
    .reserve_free_arrays(reserve_free_arrays),
    .block_stack_count  (block_stack_count),
    .node_stack_count   (node_stack_count),
    .array_stack_count  (array_stack_count),
    .block_owed         (u_reserve.block_owed),
    .node_owed          (u_reserve.node_owed),
    .array_owed         (u_reserve.array_owed),
    .stack_rd_valid     (seg_stack_rd.req_valid),
    .stack_rd_ready     (seg_stack_rd.req_ready),
    .stack_rd_addr      (seg_stack_rd.req_addr),
    .stack_rd_tag       (seg_stack_rd.req_tag),
    .stack_wr_valid     (seg_stack_wr.req_valid),
    .stack_wr_ready     (seg_stack_wr.req_ready),
    .stack_wr_addr      (seg_stack_wr.req_addr),
    .stack_wr_data      (seg_stack_wr.req_data)
);
