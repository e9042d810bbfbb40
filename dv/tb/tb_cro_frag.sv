module tb_cro_frag
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cfg_enable,
    input  logic        [ BLOCK_PTR_W:0] cfg_pool_blocks,
    input  logic        [          21:0] cfg_node_count,
    input  mem_addr_t                    cfg_base_block_pool,
    input  mem_addr_t                    cfg_base_link_table,
    input  mem_addr_t                    cfg_base_frag,
    input  mem_addr_t                    cfg_base_block_stack,
    input  mem_addr_t                    cfg_base_node_stack,
    input  mem_addr_t                    cfg_base_seg_stack,
    input  digest_key_t                  cfg_digest_key,
    input  time_t                        cfg_frag_timeout,
    input  time_t                        now,
    input  logic                         frag0_valid,
    output logic                         frag0_ready,
    input  desc_t                        frag0_desc,
    input  logic                         frag0_pay_valid,
    output logic                         frag0_pay_ready,
    input  logic        [         511:0] frag0_pay_data,
    input  logic        [          63:0] frag0_pay_keep,
    input  logic                         frag0_pay_last,
    input  pay_meta_t                    frag0_pay_meta,
    input  logic                         frag1_valid,
    output logic                         frag1_ready,
    input  desc_t                        frag1_desc,
    input  logic                         frag1_pay_valid,
    output logic                         frag1_pay_ready,
    input  logic        [         511:0] frag1_pay_data,
    input  logic        [          63:0] frag1_pay_keep,
    input  logic                         frag1_pay_last,
    input  pay_meta_t                    frag1_pay_meta,
    output logic                         req_valid,
    input  logic                         req_ready,
    output ctl_req_t                     req,
    output desc_t                        req_desc,
    input  logic                         chain_valid,
    output logic                         chain_ready,
    input  node_ptr_t                    chain_leaf,
    output logic                         event_valid,
    output event_t                       event_data,
    output logic        [FRAG_STATS-1:0] stat_inc,
    output logic        [DESC_INDEX_W:0] frag_used,
    output logic        [ BLOCK_PTR_W:0] free_blocks,
    output logic        [          21:0] free_nodes,
    output logic                         buf_event_valid,
    output event_t                       buf_event_data,
    output logic                         frag_rd_req_valid,
    input  logic                         frag_rd_req_ready,
    output mem_addr_t                    frag_rd_req_addr,
    output mem_beats_t                   frag_rd_req_beats,
    output mem_tag_t                     frag_rd_req_tag,
    input  logic                         frag_rd_rsp_valid,
    input  data_t                        frag_rd_rsp_data,
    input  mem_tag_t                     frag_rd_rsp_tag,
    input  logic                         frag_rd_rsp_last,
    output logic                         frag_wr_req_valid,
    input  logic                         frag_wr_req_ready,
    output mem_addr_t                    frag_wr_req_addr,
    output data_t                        frag_wr_req_data,
    output keep_t                        frag_wr_req_strb,
    output logic                         frag_wr_req_ack,
    output mem_tag_t                     frag_wr_req_tag,
    input  logic                         frag_wr_rsp_valid,
    input  mem_tag_t                     frag_wr_rsp_tag,
    output logic                         block_rd_req_valid,
    input  logic                         block_rd_req_ready,
    output mem_addr_t                    block_rd_req_addr,
    output mem_beats_t                   block_rd_req_beats,
    output mem_tag_t                     block_rd_req_tag,
    input  logic                         block_rd_rsp_valid,
    input  data_t                        block_rd_rsp_data,
    input  mem_tag_t                     block_rd_rsp_tag,
    input  logic                         block_rd_rsp_last,
    output logic                         block_wr_req_valid,
    input  logic                         block_wr_req_ready,
    output mem_addr_t                    block_wr_req_addr,
    output data_t                        block_wr_req_data,
    output keep_t                        block_wr_req_strb,
    output logic                         block_wr_req_ack,
    output mem_tag_t                     block_wr_req_tag,
    input  logic                         block_wr_rsp_valid,
    input  mem_tag_t                     block_wr_rsp_tag,
    output logic                         stack_rd_req_valid,
    input  logic                         stack_rd_req_ready,
    output mem_addr_t                    stack_rd_req_addr,
    output mem_beats_t                   stack_rd_req_beats,
    output mem_tag_t                     stack_rd_req_tag,
    input  logic                         stack_rd_rsp_valid,
    input  data_t                        stack_rd_rsp_data,
    input  mem_tag_t                     stack_rd_rsp_tag,
    input  logic                         stack_rd_rsp_last,
    output logic                         stack_wr_req_valid,
    input  logic                         stack_wr_req_ready,
    output mem_addr_t                    stack_wr_req_addr,
    output data_t                        stack_wr_req_data,
    output keep_t                        stack_wr_req_strb,
    output logic                         stack_wr_req_ack,
    output mem_tag_t                     stack_wr_req_tag,
    input  logic                         stack_wr_rsp_valid,
    input  mem_tag_t                     stack_wr_rsp_tag
);

  cro_cfg_if cfg_bus ();
  cro_desc_if frag_bus[PORTS] ();
  cro_pay_if frag_pay_bus[PORTS] ();
  cro_buf_if seg_buf ();
  cro_buf_if frag_buf ();
  cro_free_if seg_free ();
  cro_free_if frag_free ();
  cro_free_if drain_free[LANES] ();
  cro_mem_rd_if frag_rd ();
  cro_mem_wr_if frag_wr ();
  cro_mem_rd_if block_rd ();
  cro_mem_wr_if block_wr ();
  cro_mem_rd_if seg_stack_rd ();
  cro_mem_wr_if seg_stack_wr ();
  cro_req_if req_bus ();
  cro_free_if chain_bus ();
  cro_event_if event_bus ();
  cro_event_if buf_event_bus ();
  cro_stat_if #(.COUNT(FRAG_STATS)) stat_bus ();
  cro_stat_if #(.COUNT(cro_buf_pkg::BUF_STATS)) buf_stat_bus ();

  // configuration fields the two units read, the rest zero
  always_comb begin
    cfg_bus.cfg = '0;
    cfg_bus.cfg.enable = cfg_enable;
    cfg_bus.cfg.pool_blocks = cfg_pool_blocks;
    cfg_bus.cfg.node_count = cfg_node_count;
    cfg_bus.cfg.seg_array_log2 = 5'd4;
    cfg_bus.cfg.base_block_pool = cfg_base_block_pool;
    cfg_bus.cfg.base_link_table = cfg_base_link_table;
    cfg_bus.cfg.base_frag = cfg_base_frag;
    cfg_bus.cfg.base_block_stack = cfg_base_block_stack;
    cfg_bus.cfg.base_node_stack = cfg_base_node_stack;
    cfg_bus.cfg.base_seg_stack = cfg_base_seg_stack;
    cfg_bus.cfg.digest_key = cfg_digest_key;
    cfg_bus.cfg.frag_timeout = cfg_frag_timeout;
    cfg_bus.cfg.dir_quota_blocks = 24'd961;
    cfg_bus.cfg.low_watermark = '0;
    cfg_bus.cfg.high_watermark = '0;
  end

  // fragment ports
  assign frag_bus[0].valid = frag0_valid;
  assign frag_bus[0].desc = frag0_desc;
  assign frag_pay_bus[0].valid = frag0_pay_valid;
  assign frag_pay_bus[0].data = frag0_pay_data;
  assign frag_pay_bus[0].keep = frag0_pay_keep;
  assign frag_pay_bus[0].last = frag0_pay_last;
  assign frag_pay_bus[0].meta = frag0_pay_meta;
  assign frag_bus[0].reread_ready = 1'b0;
  assign frag_bus[0].reread_rsp_valid = 1'b0;
  assign frag_bus[0].reread_rsp_desc = '0;
  assign frag0_ready = frag_bus[0].ready;
  assign frag0_pay_ready = frag_pay_bus[0].ready;
  assign frag_bus[1].valid = frag1_valid;
  assign frag_bus[1].desc = frag1_desc;
  assign frag_pay_bus[1].valid = frag1_pay_valid;
  assign frag_pay_bus[1].data = frag1_pay_data;
  assign frag_pay_bus[1].keep = frag1_pay_keep;
  assign frag_pay_bus[1].last = frag1_pay_last;
  assign frag_pay_bus[1].meta = frag1_pay_meta;
  assign frag_bus[1].reread_ready = 1'b0;
  assign frag_bus[1].reread_rsp_valid = 1'b0;
  assign frag_bus[1].reread_rsp_desc = '0;
  assign frag1_ready = frag_bus[1].ready;
  assign frag1_pay_ready = frag_pay_bus[1].ready;

  // idle clients of the pool
  assign seg_buf.reserve_valid = 1'b0;
  assign seg_buf.reserve_blocks = '0;
  assign seg_buf.reserve_nodes = '0;
  assign seg_buf.reserve_array = 1'b0;
  assign seg_buf.reserve_quota = 1'b0;
  assign seg_buf.reserve_dir_blocks = '0;
  assign seg_buf.reserve_flow_id = '0;
  assign seg_buf.reserve_dir = 1'b0;
  assign seg_buf.reserve_seq = '0;
  assign seg_buf.reserve_length = '0;
  assign seg_buf.block_pop = 1'b0;
  assign seg_buf.node_pop = 1'b0;
  assign seg_buf.array_pop = 1'b0;
  assign seg_free.valid = 1'b0;
  assign seg_free.kind = FREE_BLOCK;
  assign seg_free.ptr = '0;
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign drain_free[l].valid = 1'b0;
    assign drain_free[l].kind  = FREE_BLOCK;
    assign drain_free[l].ptr   = '0;
  end

  // dram clients
  assign frag_rd_req_valid = frag_rd.req_valid;
  assign frag_rd_req_addr = frag_rd.req_addr;
  assign frag_rd_req_beats = frag_rd.req_beats;
  assign frag_rd_req_tag = frag_rd.req_tag;
  assign frag_rd.req_ready = frag_rd_req_ready;
  assign frag_rd.rsp_valid = frag_rd_rsp_valid;
  assign frag_rd.rsp_data = frag_rd_rsp_data;
  assign frag_rd.rsp_tag = frag_rd_rsp_tag;
  assign frag_rd.rsp_last = frag_rd_rsp_last;
  assign frag_wr_req_valid = frag_wr.req_valid;
  assign frag_wr_req_addr = frag_wr.req_addr;
  assign frag_wr_req_data = frag_wr.req_data;
  assign frag_wr_req_strb = frag_wr.req_strb;
  assign frag_wr_req_ack = frag_wr.req_ack;
  assign frag_wr_req_tag = frag_wr.req_tag;
  assign frag_wr.req_ready = frag_wr_req_ready;
  assign frag_wr.rsp_valid = frag_wr_rsp_valid;
  assign frag_wr.rsp_tag = frag_wr_rsp_tag;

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

  // outputs
  assign req_valid = req_bus.valid;
  assign req_bus.ready = req_ready;
  assign req = req_bus.req;
  assign chain_bus.valid = chain_valid;
  assign chain_bus.kind = FREE_NODE;
  assign chain_bus.ptr = block_ptr_t'(chain_leaf);
  assign chain_ready = chain_bus.ready;
  assign event_valid = event_bus.valid;
  assign event_data = event_bus.event_data;
  assign buf_event_valid = buf_event_bus.valid;
  assign buf_event_data = buf_event_bus.event_data;
  assign stat_inc = stat_bus.inc;

  logic [SEG_PTR_W:0] free_seg_arrays;
  logic pressure;

  assign cfg_bus.status = '0;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_outputs = ^{stat_bus.amount, buf_stat_bus.inc, buf_stat_bus.amount,
      seg_buf.reserve_ready, seg_buf.grant_valid, seg_buf.grant, seg_buf.block_ptr,
      seg_buf.node_ptr, seg_buf.array_ptr, seg_buf.pressure, seg_free.ready,
      drain_free[0].ready, drain_free[1].ready, free_seg_arrays, pressure, cfg_bus.status,
      frag_bus[0].reread_valid, frag_bus[0].reread_slot, frag_bus[1].reread_valid,
      frag_bus[1].reread_slot};

  cro_frag u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus),
      .now         (now),
      .frag        (frag_bus),
      .frag_pay    (frag_pay_bus),
      .frag_buf    (frag_buf),
      .frag_free   (frag_free),
      .rd          (frag_rd),
      .wr          (frag_wr),
      .req         (req_bus),
      .req_desc    (req_desc),
      .chain_return(chain_bus),
      .event_out   (event_bus),
      .stat        (stat_bus),
      .frag_used   (frag_used)
  );

  cro_buf u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus.cfg),
      .seg_buf        (seg_buf),
      .frag_buf       (frag_buf),
      .seg_free       (seg_free),
      .frag_free      (frag_free),
      .drain_free     (drain_free),
      .block_rd       (block_rd),
      .block_wr       (block_wr),
      .seg_stack_rd   (seg_stack_rd),
      .seg_stack_wr   (seg_stack_wr),
      .event_out      (buf_event_bus),
      .stat           (buf_stat_bus),
      .free_blocks    (free_blocks),
      .free_nodes     (free_nodes),
      .free_seg_arrays(free_seg_arrays),
      .pressure       (pressure)
  );

endmodule
