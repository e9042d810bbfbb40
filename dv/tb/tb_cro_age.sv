module tb_cro_age
  import cro_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  cfg_t                       cfg,
    input  logic                       table_ready,
    input  logic                       pressure,
    output time_t                      now,
    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output mem_addr_t                  rd_req_addr,
    output mem_beats_t                 rd_req_beats,
    output mem_tag_t                   rd_req_tag,
    input  logic                       rd_rsp_valid,
    input  data_t                      rd_rsp_data,
    input  mem_tag_t                   rd_rsp_tag,
    input  logic                       rd_rsp_last,
    output logic                       probe_valid,
    input  logic                       probe_ready,
    output ctl_req_t                   probe_req,
    output logic                       flush_valid,
    input  logic                       flush_ready,
    output ctl_req_t                   flush_req,
    input  logic                       flush_done,
    input  logic                       track_valid,
    input  flow_id_t                   track_flow_id,
    input  logic                       track_dir,
    input  logic       [BLOCK_PTR_W:0] track_blocks,
    input  logic                       track_keyed,
    input  flow_key_t                  track_key,
    output logic                       stat_buckets,
    output logic                       stat_probes,
    output logic                       stat_flushes
);

  cro_mem_rd_if rd_bus ();
  cro_req_if probe_bus ();
  cro_req_if flush_bus ();
  cro_track_if track_bus ();

  assign rd_req_valid      = rd_bus.req_valid;
  assign rd_bus.req_ready  = rd_req_ready;
  assign rd_req_addr       = rd_bus.req_addr;
  assign rd_req_beats      = rd_bus.req_beats;
  assign rd_req_tag        = rd_bus.req_tag;
  assign rd_bus.rsp_valid  = rd_rsp_valid;
  assign rd_bus.rsp_data   = rd_rsp_data;
  assign rd_bus.rsp_tag    = rd_rsp_tag;
  assign rd_bus.rsp_last   = rd_rsp_last;

  assign probe_valid       = probe_bus.valid;
  assign probe_bus.ready   = probe_ready;
  assign probe_req         = probe_bus.req;
  assign flush_valid       = flush_bus.valid;
  assign flush_bus.ready   = flush_ready;
  assign flush_req         = flush_bus.req;

  assign track_bus.valid   = track_valid;
  assign track_bus.flow_id = track_flow_id;
  assign track_bus.dir     = track_dir;
  assign track_bus.blocks  = track_blocks;
  assign track_bus.keyed   = track_keyed;
  assign track_bus.key     = track_key;

  cro_age u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .now  (now)
  );

  cro_age_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .table_ready(table_ready),
      .now        (now),
      .rd         (rd_bus.client),
      .probe      (probe_bus.source),
      .bucket_read(stat_buckets),
      .probe_sent (stat_probes)
  );

  cro_age_track u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .track     (track_bus.age),
      .pressure  (pressure),
      .flush     (flush_bus.source),
      .flush_done(flush_done),
      .flush_sent(stat_flushes)
  );

endmodule
