module cro_buf
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter int BLOCK_W      = BLOCK_PTR_W,
    parameter int NODE_W       = NODE_PTR_W,
    parameter int ARRAY_W      = SEG_PTR_W,
    parameter int BLOCK_CACHE  = 512,
    parameter int BLOCK_REFILL = 192,
    parameter int BLOCK_SPILL  = 384,
    parameter int SMALL_CACHE  = 128,
    parameter int SMALL_REFILL = 32,
    parameter int SMALL_SPILL  = 96,
    parameter int STAGE_BLOCKS = 96,
    parameter int STAGE_NODES  = 8,
    parameter int STAGE_ARRAYS = 2
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the unit reads only the pool sizes, stack bases, quota and watermarks
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cro_buf_if.pool  seg_buf,
    cro_buf_if.pool  frag_buf,
    cro_free_if.pool seg_free,
    cro_free_if.pool frag_free,
    cro_free_if.pool drain_free[LANES],

    cro_mem_rd_if.client block_rd,
    cro_mem_wr_if.client block_wr,
    cro_mem_rd_if.client seg_stack_rd,
    cro_mem_wr_if.client seg_stack_wr,

    cro_event_if.source event_out,
    cro_stat_if.source  stat,

    output logic [BLOCK_PTR_W:0] free_blocks,
    output logic [         21:0] free_nodes,
    output logic [  SEG_PTR_W:0] free_seg_arrays,
    output logic                 pressure
);

  if (BLOCK_W > BLOCK_PTR_W || NODE_W > NODE_PTR_W || ARRAY_W > SEG_PTR_W) begin : g_widths
    $error("cro_buf: number widths exceed the pointer types");
  end

  logic                        open;
  logic                        init;

  // stacks
  logic                        block_alloc_valid;
  logic                        block_alloc_ready;
  logic       [   BLOCK_W-1:0] block_alloc_ptr;
  logic                        block_free_valid;
  logic                        block_free_ready;
  logic       [   BLOCK_W-1:0] block_free_ptr;
  logic                        node_alloc_valid;
  logic                        node_alloc_ready;
  logic       [    NODE_W-1:0] node_alloc_ptr;
  logic                        node_free_valid;
  logic                        node_free_ready;
  logic       [    NODE_W-1:0] node_free_ptr;
  logic                        array_alloc_valid;
  logic                        array_alloc_ready;
  logic       [   ARRAY_W-1:0] array_alloc_ptr;
  logic                        array_free_valid;
  logic                        array_free_ready;
  logic       [   ARRAY_W-1:0] array_free_ptr;

  // free ports
  logic       [FREE_PORTS-1:0] free_valid;
  logic       [FREE_PORTS-1:0] free_ready;
  free_kind_e [FREE_PORTS-1:0] free_kind;
  block_ptr_t [FREE_PORTS-1:0] free_ptr;

  // stack levels, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-variable
  logic       [     BLOCK_W:0] block_stack_count;
  logic       [      NODE_W:0] node_stack_count;
  logic       [     ARRAY_W:0] array_stack_count;
  logic                        block_stack_empty;
  logic                        node_stack_empty;
  logic                        array_stack_empty;
  // slang lint_on unused-but-set-variable
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [     BLOCK_W:0] count_blocks;
  logic       [      NODE_W:0] count_nodes;
  logic       [     ARRAY_W:0] count_arrays;
  logic       [     BLOCK_W:0] reserve_free_blocks;
  logic       [      NODE_W:0] reserve_free_nodes;
  logic       [     ARRAY_W:0] reserve_free_arrays;

  cro_mem_rd_if array_rd ();
  cro_mem_wr_if array_wr ();
  cro_mem_rd_if node_rd ();
  cro_mem_wr_if node_wr ();

  // the stacks load their sizes and bases at the first enable, once the static registers hold
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (cfg.enable) begin
      open <= 1'b1;
    end
  end

  assign init = cfg.enable && !open;

  assign count_blocks = cfg.pool_blocks[BLOCK_W:0];
  assign count_nodes = cfg.node_count[NODE_W:0];
  assign count_arrays = (ARRAY_W + 1)'(1'b1) << cfg.seg_array_log2;

  cro_free_stack #(
      .PTR_W      (BLOCK_W),
      .CACHE_DEPTH(BLOCK_CACHE),
      .REFILL_LOW (BLOCK_REFILL),
      .SPILL_HIGH (BLOCK_SPILL),
      .TAG_BASE   (TAG_BLOCK_STACK),
      .COALESCE   (1'b0)
  ) u_blocks (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_count  (count_blocks),
      .cfg_base   (cfg.base_block_stack),
      .init       (init),
      .alloc_valid(block_alloc_valid),
      .alloc_ready(block_alloc_ready),
      .alloc_ptr  (block_alloc_ptr),
      .free_valid (block_free_valid),
      .free_ready (block_free_ready),
      .free_ptr   (block_free_ptr),
      .free_count (block_stack_count),
      .empty      (block_stack_empty),
      .mem_rd     (block_rd),
      .mem_wr     (block_wr)
  );

  cro_free_stack #(
      .PTR_W      (NODE_W),
      .CACHE_DEPTH(SMALL_CACHE),
      .REFILL_LOW (SMALL_REFILL),
      .SPILL_HIGH (SMALL_SPILL),
      .TAG_BASE   (TAG_NODE_STACK),
      .COALESCE   (1'b0)
  ) u_nodes (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_count  (count_nodes),
      .cfg_base   (cfg.base_node_stack),
      .init       (init),
      .alloc_valid(node_alloc_valid),
      .alloc_ready(node_alloc_ready),
      .alloc_ptr  (node_alloc_ptr),
      .free_valid (node_free_valid),
      .free_ready (node_free_ready),
      .free_ptr   (node_free_ptr),
      .free_count (node_stack_count),
      .empty      (node_stack_empty),
      .mem_rd     (node_rd.client),
      .mem_wr     (node_wr.client)
  );

  cro_free_stack #(
      .PTR_W      (ARRAY_W),
      .CACHE_DEPTH(SMALL_CACHE),
      .REFILL_LOW (SMALL_REFILL),
      .SPILL_HIGH (SMALL_SPILL),
      .TAG_BASE   (TAG_ARRAY_STACK),
      .COALESCE   (1'b0)
  ) u_arrays (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_count  (count_arrays),
      .cfg_base   (cfg.base_seg_stack),
      .init       (init),
      .alloc_valid(array_alloc_valid),
      .alloc_ready(array_alloc_ready),
      .alloc_ptr  (array_alloc_ptr),
      .free_valid (array_free_valid),
      .free_ready (array_free_ready),
      .free_ptr   (array_free_ptr),
      .free_count (array_stack_count),
      .empty      (array_stack_empty),
      .mem_rd     (array_rd.client),
      .mem_wr     (array_wr.client)
  );

  // node and array stacks share CLIENT_SEG_STACK
  cro_buf_share u_share (
      .clk     (clk),
      .rst_n   (rst_n),
      .array_rd(array_rd.mem),
      .array_wr(array_wr.mem),
      .node_rd (node_rd.mem),
      .node_wr (node_wr.mem),
      .mem_rd  (seg_stack_rd),
      .mem_wr  (seg_stack_wr)
  );

  // free ports in arbiter order
  assign free_valid[FREE_SEG]  = seg_free.valid;
  assign free_kind[FREE_SEG]   = seg_free.kind;
  assign free_ptr[FREE_SEG]    = seg_free.ptr;
  assign seg_free.ready        = free_ready[FREE_SEG];
  assign free_valid[FREE_FRAG] = frag_free.valid;
  assign free_kind[FREE_FRAG]  = frag_free.kind;
  assign free_ptr[FREE_FRAG]   = frag_free.ptr;
  assign frag_free.ready       = free_ready[FREE_FRAG];

  for (genvar l = 0; l < LANES; l++) begin : g_drain
    assign free_valid[FREE_DRAIN0+l] = drain_free[l].valid;
    assign free_kind[FREE_DRAIN0+l]  = drain_free[l].kind;
    assign free_ptr[FREE_DRAIN0+l]   = drain_free[l].ptr;
    assign drain_free[l].ready       = free_ready[FREE_DRAIN0+l];
  end

  cro_buf_free #(
      .BLOCK_W(BLOCK_W),
      .NODE_W (NODE_W),
      .ARRAY_W(ARRAY_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .open       (open),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_kind  (free_kind),
      .free_ptr   (free_ptr),
      .block_valid(block_free_valid),
      .block_ready(block_free_ready),
      .block_ptr  (block_free_ptr),
      .node_valid (node_free_valid),
      .node_ready (node_free_ready),
      .node_ptr   (node_free_ptr),
      .array_valid(array_free_valid),
      .array_ready(array_free_ready),
      .array_ptr  (array_free_ptr)
  );

  cro_buf_reserve #(
      .BLOCK_W     (BLOCK_W),
      .NODE_W      (NODE_W),
      .ARRAY_W     (ARRAY_W),
      .STAGE_BLOCKS(STAGE_BLOCKS),
      .STAGE_NODES (STAGE_NODES),
      .STAGE_ARRAYS(STAGE_ARRAYS)
  ) u_reserve (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .open             (open),
      .seg_buf          (seg_buf),
      .frag_buf         (frag_buf),
      .block_alloc_valid(block_alloc_valid),
      .block_alloc_ready(block_alloc_ready),
      .block_alloc_ptr  (block_alloc_ptr),
      .node_alloc_valid (node_alloc_valid),
      .node_alloc_ready (node_alloc_ready),
      .node_alloc_ptr   (node_alloc_ptr),
      .array_alloc_valid(array_alloc_valid),
      .array_alloc_ready(array_alloc_ready),
      .array_alloc_ptr  (array_alloc_ptr),
      .block_freed      (block_free_valid && block_free_ready),
      .node_freed       (node_free_valid && node_free_ready),
      .array_freed      (array_free_valid && array_free_ready),
      .free_blocks      (reserve_free_blocks),
      .free_nodes       (reserve_free_nodes),
      .free_arrays      (reserve_free_arrays),
      .pressure         (pressure),
      .event_out        (event_out),
      .stat             (stat)
  );

  // gauges
  always_comb begin
    free_blocks                = '0;
    free_nodes                 = '0;
    free_seg_arrays            = '0;
    free_blocks[BLOCK_W:0]     = reserve_free_blocks;
    free_nodes[NODE_W:0]       = reserve_free_nodes;
    free_seg_arrays[ARRAY_W:0] = reserve_free_arrays;
  end

endmodule
