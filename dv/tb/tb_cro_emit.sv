module tb_cro_emit
  import cro_pkg::*;
#(
    parameter int STATS = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  cfg_t                               cfg,
    input  logic                               cut0_valid,
    output logic                               cut0_ready,
    input  data_t                              cut0_data,
    input  keep_t                              cut0_keep,
    input  logic                               cut0_last,
    input  pay_meta_t                          cut0_meta,
    input  logic                               cut1_valid,
    output logic                               cut1_ready,
    input  data_t                              cut1_data,
    input  keep_t                              cut1_keep,
    input  logic                               cut1_last,
    input  pay_meta_t                          cut1_meta,
    input  logic                               notice0_valid,
    input  flow_id_t                           notice0_flow_id,
    input  logic                               notice0_dir,
    input  logic                               notice0_ctx_valid,
    input  logic                               notice0_end_of_stream,
    input  logic                               notice0_abort,
    input  logic                               notice1_valid,
    input  flow_id_t                           notice1_flow_id,
    input  logic                               notice1_dir,
    input  logic                               notice1_ctx_valid,
    input  logic                               notice1_end_of_stream,
    input  logic                               notice1_abort,
    output data_t                              m0_scan_tdata,
    output keep_t                              m0_scan_tkeep,
    output logic                               m0_scan_tlast,
    output logic       [SCAN_USER_W-1:0]       m0_scan_tuser,
    output logic                               m0_scan_tvalid,
    input  logic                               m0_scan_tready,
    output data_t                              m1_scan_tdata,
    output keep_t                              m1_scan_tkeep,
    output logic                               m1_scan_tlast,
    output logic       [SCAN_USER_W-1:0]       m1_scan_tuser,
    output logic                               m1_scan_tvalid,
    input  logic                               m1_scan_tready,
    input  data_t                              s0_ctx_tdata,
    input  keep_t                              s0_ctx_tkeep,
    input  logic                               s0_ctx_tlast,
    input  logic       [ CTX_USER_W-1:0]       s0_ctx_tuser,
    input  logic                               s0_ctx_tvalid,
    output logic                               s0_ctx_tready,
    input  data_t                              s1_ctx_tdata,
    input  keep_t                              s1_ctx_tkeep,
    input  logic                               s1_ctx_tlast,
    input  logic       [ CTX_USER_W-1:0]       s1_ctx_tuser,
    input  logic                               s1_ctx_tvalid,
    output logic                               s1_ctx_tready,
    output logic                               mem_rd_req_valid,
    input  logic                               mem_rd_req_ready,
    output mem_addr_t                          mem_rd_req_addr,
    output mem_beats_t                         mem_rd_req_beats,
    output mem_tag_t                           mem_rd_req_tag,
    input  logic                               mem_rd_rsp_valid,
    input  data_t                              mem_rd_rsp_data,
    input  mem_tag_t                           mem_rd_rsp_tag,
    input  logic                               mem_rd_rsp_last,
    output logic                               mem_wr_req_valid,
    input  logic                               mem_wr_req_ready,
    output mem_addr_t                          mem_wr_req_addr,
    output data_t                              mem_wr_req_data,
    output keep_t                              mem_wr_req_strb,
    output logic                               mem_wr_req_ack,
    output mem_tag_t                           mem_wr_req_tag,
    input  logic                               mem_wr_rsp_valid,
    input  mem_tag_t                           mem_wr_rsp_tag,
    output logic                               event_valid,
    output event_t                             event_data,
    output logic       [      STATS-1:0]       stat_inc,
    output logic       [      STATS-1:0][15:0] stat_amount
);

  cro_pay_if cut[LANES] ();
  cro_notice_if notice[LANES] ();
  cro_drain_if drain[LANES] ();
  cro_axis_if #(.USER_BITS(SCAN_USER_W)) scan[LANES] ();
  cro_axis_if #(.USER_BITS(CTX_USER_W)) ctx[LANES] ();
  cro_req_if done[LANES] ();
  cro_mem_rd_if mem_rd ();
  cro_mem_wr_if mem_wr ();
  cro_event_if event_bus ();
  cro_stat_if #(.COUNT(STATS)) stat_bus ();

  // lane 0
  assign cut[0].valid            = cut0_valid;
  assign cut[0].data             = cut0_data;
  assign cut[0].keep             = cut0_keep;
  assign cut[0].last             = cut0_last;
  assign cut[0].meta             = cut0_meta;
  assign cut0_ready              = cut[0].ready;
  assign notice[0].valid         = notice0_valid;
  assign notice[0].flow_id       = notice0_flow_id;
  assign notice[0].dir           = notice0_dir;
  assign notice[0].ctx_valid     = notice0_ctx_valid;
  assign notice[0].end_of_stream = notice0_end_of_stream;
  assign notice[0].abort         = notice0_abort;
  assign m0_scan_tdata           = scan[0].tdata;
  assign m0_scan_tkeep           = scan[0].tkeep;
  assign m0_scan_tlast           = scan[0].tlast;
  assign m0_scan_tuser           = scan[0].tuser;
  assign m0_scan_tvalid          = scan[0].tvalid;
  assign scan[0].tready          = m0_scan_tready;
  assign ctx[0].tdata            = s0_ctx_tdata;
  assign ctx[0].tkeep            = s0_ctx_tkeep;
  assign ctx[0].tlast            = s0_ctx_tlast;
  assign ctx[0].tuser            = s0_ctx_tuser;
  assign ctx[0].tvalid           = s0_ctx_tvalid;
  assign s0_ctx_tready           = ctx[0].tready;

  // lane 1
  assign cut[1].valid            = cut1_valid;
  assign cut[1].data             = cut1_data;
  assign cut[1].keep             = cut1_keep;
  assign cut[1].last             = cut1_last;
  assign cut[1].meta             = cut1_meta;
  assign cut1_ready              = cut[1].ready;
  assign notice[1].valid         = notice1_valid;
  assign notice[1].flow_id       = notice1_flow_id;
  assign notice[1].dir           = notice1_dir;
  assign notice[1].ctx_valid     = notice1_ctx_valid;
  assign notice[1].end_of_stream = notice1_end_of_stream;
  assign notice[1].abort         = notice1_abort;
  assign m1_scan_tdata           = scan[1].tdata;
  assign m1_scan_tkeep           = scan[1].tkeep;
  assign m1_scan_tlast           = scan[1].tlast;
  assign m1_scan_tuser           = scan[1].tuser;
  assign m1_scan_tvalid          = scan[1].tvalid;
  assign scan[1].tready          = m1_scan_tready;
  assign ctx[1].tdata            = s1_ctx_tdata;
  assign ctx[1].tkeep            = s1_ctx_tkeep;
  assign ctx[1].tlast            = s1_ctx_tlast;
  assign ctx[1].tuser            = s1_ctx_tuser;
  assign ctx[1].tvalid           = s1_ctx_tvalid;
  assign s1_ctx_tready           = ctx[1].tready;

  // drains and done reports are not connected yet
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  for (genvar l = 0; l < LANES; l++) begin : g_tie
    assign unused[l]                     = drain[l].pop_ready ^ done[l].valid ^ (^done[l].req);
    assign drain[l].pop_valid            = 1'b0;
    assign drain[l].pop                  = '0;
    assign drain[l].extend_valid         = 1'b0;
    assign drain[l].extend_dir           = 1'b0;
    assign drain[l].extend_flow_id       = '0;
    assign drain[l].extend_stop          = '0;
    assign drain[l].extend_end_of_stream = 1'b0;
    assign drain[l].extend_abort         = 1'b0;
    assign drain[l].finish_valid         = 1'b0;
    assign drain[l].finish_flow_id       = '0;
    assign drain[l].finish_dir           = 1'b0;
    assign done[l].ready                 = 1'b1;
  end

  // dram client
  assign mem_rd_req_valid = mem_rd.req_valid;
  assign mem_rd_req_addr  = mem_rd.req_addr;
  assign mem_rd_req_beats = mem_rd.req_beats;
  assign mem_rd_req_tag   = mem_rd.req_tag;
  assign mem_rd.req_ready = mem_rd_req_ready;
  assign mem_rd.rsp_valid = mem_rd_rsp_valid;
  assign mem_rd.rsp_data  = mem_rd_rsp_data;
  assign mem_rd.rsp_tag   = mem_rd_rsp_tag;
  assign mem_rd.rsp_last  = mem_rd_rsp_last;
  assign mem_wr_req_valid = mem_wr.req_valid;
  assign mem_wr_req_addr  = mem_wr.req_addr;
  assign mem_wr_req_data  = mem_wr.req_data;
  assign mem_wr_req_strb  = mem_wr.req_strb;
  assign mem_wr_req_ack   = mem_wr.req_ack;
  assign mem_wr_req_tag   = mem_wr.req_tag;
  assign mem_wr.req_ready = mem_wr_req_ready;
  assign mem_wr.rsp_valid = mem_wr_rsp_valid;
  assign mem_wr.rsp_tag   = mem_wr_rsp_tag;

  // events and statistics
  assign event_valid = event_bus.valid;
  assign event_data  = event_bus.event_data;
  assign stat_inc    = stat_bus.inc;
  assign stat_amount = stat_bus.amount;

  cro_emit u_emit (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cut      (cut),
      .notice   (notice),
      .drain    (drain),
      .scan     (scan),
      .ctx      (ctx),
      .done     (done),
      .mem_rd   (mem_rd.client),
      .mem_wr   (mem_wr.client),
      .event_out(event_bus.source),
      .stat     (stat_bus.source)
  );

endmodule
