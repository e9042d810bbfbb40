module tb_cro_emit
  import cro_pkg::*;
#(
    parameter int STATS = 10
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
    input  logic                               drain0_pop_valid,
    output logic                               drain0_pop_ready,
    input  drain_t                             drain0_pop,
    input  logic                               drain0_extend_valid,
    input  flow_id_t                           drain0_extend_flow_id,
    input  logic                               drain0_extend_dir,
    input  seq_t                               drain0_extend_stop,
    input  logic                               drain0_extend_end_of_stream,
    input  logic                               drain0_extend_abort,
    input  logic                               drain0_finish_valid,
    input  flow_id_t                           drain0_finish_flow_id,
    input  logic                               drain0_finish_dir,
    output logic                               done0_valid,
    input  logic                               done0_ready,
    output ctl_req_t                           done0_req,
    output logic                               drain0_rd_req_valid,
    input  logic                               drain0_rd_req_ready,
    output mem_addr_t                          drain0_rd_req_addr,
    output mem_beats_t                         drain0_rd_req_beats,
    output mem_tag_t                           drain0_rd_req_tag,
    input  logic                               drain0_rd_rsp_valid,
    input  data_t                              drain0_rd_rsp_data,
    input  mem_tag_t                           drain0_rd_rsp_tag,
    input  logic                               drain0_rd_rsp_last,
    output logic                               free0_valid,
    input  logic                               free0_ready,
    output free_kind_e                         free0_kind,
    output block_ptr_t                         free0_ptr,
    input  logic                               drain1_pop_valid,
    output logic                               drain1_pop_ready,
    input  drain_t                             drain1_pop,
    input  logic                               drain1_extend_valid,
    input  flow_id_t                           drain1_extend_flow_id,
    input  logic                               drain1_extend_dir,
    input  seq_t                               drain1_extend_stop,
    input  logic                               drain1_extend_end_of_stream,
    input  logic                               drain1_extend_abort,
    input  logic                               drain1_finish_valid,
    input  flow_id_t                           drain1_finish_flow_id,
    input  logic                               drain1_finish_dir,
    output logic                               done1_valid,
    input  logic                               done1_ready,
    output ctl_req_t                           done1_req,
    output logic                               drain1_rd_req_valid,
    input  logic                               drain1_rd_req_ready,
    output mem_addr_t                          drain1_rd_req_addr,
    output mem_beats_t                         drain1_rd_req_beats,
    output mem_tag_t                           drain1_rd_req_tag,
    input  logic                               drain1_rd_rsp_valid,
    input  data_t                              drain1_rd_rsp_data,
    input  mem_tag_t                           drain1_rd_rsp_tag,
    input  logic                               drain1_rd_rsp_last,
    output logic                               free1_valid,
    input  logic                               free1_ready,
    output free_kind_e                         free1_kind,
    output block_ptr_t                         free1_ptr,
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
  cro_mem_rd_if drain_rd[LANES] ();
  cro_free_if drain_free[LANES] ();
  cro_mem_wr_if mem_wr ();
  cro_event_if event_bus ();
  cro_stat_if #(.COUNT(STATS)) stat_bus ();

  // lane 0
  assign cut[0].valid                  = cut0_valid;
  assign cut[0].data                   = cut0_data;
  assign cut[0].keep                   = cut0_keep;
  assign cut[0].last                   = cut0_last;
  assign cut[0].meta                   = cut0_meta;
  assign cut0_ready                    = cut[0].ready;
  assign notice[0].valid               = notice0_valid;
  assign notice[0].flow_id             = notice0_flow_id;
  assign notice[0].dir                 = notice0_dir;
  assign notice[0].ctx_valid           = notice0_ctx_valid;
  assign notice[0].end_of_stream       = notice0_end_of_stream;
  assign notice[0].abort               = notice0_abort;
  assign m0_scan_tdata                 = scan[0].tdata;
  assign m0_scan_tkeep                 = scan[0].tkeep;
  assign m0_scan_tlast                 = scan[0].tlast;
  assign m0_scan_tuser                 = scan[0].tuser;
  assign m0_scan_tvalid                = scan[0].tvalid;
  assign scan[0].tready                = m0_scan_tready;
  assign ctx[0].tdata                  = s0_ctx_tdata;
  assign ctx[0].tkeep                  = s0_ctx_tkeep;
  assign ctx[0].tlast                  = s0_ctx_tlast;
  assign ctx[0].tuser                  = s0_ctx_tuser;
  assign ctx[0].tvalid                 = s0_ctx_tvalid;
  assign s0_ctx_tready                 = ctx[0].tready;

  // lane 1
  assign cut[1].valid                  = cut1_valid;
  assign cut[1].data                   = cut1_data;
  assign cut[1].keep                   = cut1_keep;
  assign cut[1].last                   = cut1_last;
  assign cut[1].meta                   = cut1_meta;
  assign cut1_ready                    = cut[1].ready;
  assign notice[1].valid               = notice1_valid;
  assign notice[1].flow_id             = notice1_flow_id;
  assign notice[1].dir                 = notice1_dir;
  assign notice[1].ctx_valid           = notice1_ctx_valid;
  assign notice[1].end_of_stream       = notice1_end_of_stream;
  assign notice[1].abort               = notice1_abort;
  assign m1_scan_tdata                 = scan[1].tdata;
  assign m1_scan_tkeep                 = scan[1].tkeep;
  assign m1_scan_tlast                 = scan[1].tlast;
  assign m1_scan_tuser                 = scan[1].tuser;
  assign m1_scan_tvalid                = scan[1].tvalid;
  assign scan[1].tready                = m1_scan_tready;
  assign ctx[1].tdata                  = s1_ctx_tdata;
  assign ctx[1].tkeep                  = s1_ctx_tkeep;
  assign ctx[1].tlast                  = s1_ctx_tlast;
  assign ctx[1].tuser                  = s1_ctx_tuser;
  assign ctx[1].tvalid                 = s1_ctx_tvalid;
  assign s1_ctx_tready                 = ctx[1].tready;

  // drains of lane 0
  assign drain[0].pop_valid            = drain0_pop_valid;
  assign drain[0].pop                  = drain0_pop;
  assign drain0_pop_ready              = drain[0].pop_ready;
  assign drain[0].extend_valid         = drain0_extend_valid;
  assign drain[0].extend_flow_id       = drain0_extend_flow_id;
  assign drain[0].extend_dir           = drain0_extend_dir;
  assign drain[0].extend_stop          = drain0_extend_stop;
  assign drain[0].extend_end_of_stream = drain0_extend_end_of_stream;
  assign drain[0].extend_abort         = drain0_extend_abort;
  assign drain[0].finish_valid         = drain0_finish_valid;
  assign drain[0].finish_flow_id       = drain0_finish_flow_id;
  assign drain[0].finish_dir           = drain0_finish_dir;
  assign done0_valid                   = done[0].valid;
  assign done0_req                     = done[0].req;
  assign done[0].ready                 = done0_ready;
  assign drain0_rd_req_valid           = drain_rd[0].req_valid;
  assign drain0_rd_req_addr            = drain_rd[0].req_addr;
  assign drain0_rd_req_beats           = drain_rd[0].req_beats;
  assign drain0_rd_req_tag             = drain_rd[0].req_tag;
  assign drain_rd[0].req_ready         = drain0_rd_req_ready;
  assign drain_rd[0].rsp_valid         = drain0_rd_rsp_valid;
  assign drain_rd[0].rsp_data          = drain0_rd_rsp_data;
  assign drain_rd[0].rsp_tag           = drain0_rd_rsp_tag;
  assign drain_rd[0].rsp_last          = drain0_rd_rsp_last;
  assign free0_valid                   = drain_free[0].valid;
  assign free0_kind                    = drain_free[0].kind;
  assign free0_ptr                     = drain_free[0].ptr;
  assign drain_free[0].ready           = free0_ready;

  // drains of lane 1
  assign drain[1].pop_valid            = drain1_pop_valid;
  assign drain[1].pop                  = drain1_pop;
  assign drain1_pop_ready              = drain[1].pop_ready;
  assign drain[1].extend_valid         = drain1_extend_valid;
  assign drain[1].extend_flow_id       = drain1_extend_flow_id;
  assign drain[1].extend_dir           = drain1_extend_dir;
  assign drain[1].extend_stop          = drain1_extend_stop;
  assign drain[1].extend_end_of_stream = drain1_extend_end_of_stream;
  assign drain[1].extend_abort         = drain1_extend_abort;
  assign drain[1].finish_valid         = drain1_finish_valid;
  assign drain[1].finish_flow_id       = drain1_finish_flow_id;
  assign drain[1].finish_dir           = drain1_finish_dir;
  assign done1_valid                   = done[1].valid;
  assign done1_req                     = done[1].req;
  assign done[1].ready                 = done1_ready;
  assign drain1_rd_req_valid           = drain_rd[1].req_valid;
  assign drain1_rd_req_addr            = drain_rd[1].req_addr;
  assign drain1_rd_req_beats           = drain_rd[1].req_beats;
  assign drain1_rd_req_tag             = drain_rd[1].req_tag;
  assign drain_rd[1].req_ready         = drain1_rd_req_ready;
  assign drain_rd[1].rsp_valid         = drain1_rd_rsp_valid;
  assign drain_rd[1].rsp_data          = drain1_rd_rsp_data;
  assign drain_rd[1].rsp_tag           = drain1_rd_rsp_tag;
  assign drain_rd[1].rsp_last          = drain1_rd_rsp_last;
  assign free1_valid                   = drain_free[1].valid;
  assign free1_kind                    = drain_free[1].kind;
  assign free1_ptr                     = drain_free[1].ptr;
  assign drain_free[1].ready           = free1_ready;

  // dram client
  assign mem_rd_req_valid              = mem_rd.req_valid;
  assign mem_rd_req_addr               = mem_rd.req_addr;
  assign mem_rd_req_beats              = mem_rd.req_beats;
  assign mem_rd_req_tag                = mem_rd.req_tag;
  assign mem_rd.req_ready              = mem_rd_req_ready;
  assign mem_rd.rsp_valid              = mem_rd_rsp_valid;
  assign mem_rd.rsp_data               = mem_rd_rsp_data;
  assign mem_rd.rsp_tag                = mem_rd_rsp_tag;
  assign mem_rd.rsp_last               = mem_rd_rsp_last;
  assign mem_wr_req_valid              = mem_wr.req_valid;
  assign mem_wr_req_addr               = mem_wr.req_addr;
  assign mem_wr_req_data               = mem_wr.req_data;
  assign mem_wr_req_strb               = mem_wr.req_strb;
  assign mem_wr_req_ack                = mem_wr.req_ack;
  assign mem_wr_req_tag                = mem_wr.req_tag;
  assign mem_wr.req_ready              = mem_wr_req_ready;
  assign mem_wr.rsp_valid              = mem_wr_rsp_valid;
  assign mem_wr.rsp_tag                = mem_wr_rsp_tag;

  // events and statistics
  assign event_valid                   = event_bus.valid;
  assign event_data                    = event_bus.event_data;
  assign stat_inc                      = stat_bus.inc;
  assign stat_amount                   = stat_bus.amount;

  cro_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .cut       (cut),
      .notice    (notice),
      .drain     (drain),
      .scan      (scan),
      .ctx       (ctx),
      .done      (done),
      .drain_rd  (drain_rd),
      .drain_free(drain_free),
      .mem_rd    (mem_rd.client),
      .mem_wr    (mem_wr.client),
      .event_out (event_bus.source),
      .stat      (stat_bus.source)
  );

endmodule
