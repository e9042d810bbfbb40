module cro_age_sweep_chk
  import cro_pkg::*;
#(
    parameter int PROBE_DEPTH = 32,
    parameter int READS       = 8,
    parameter int CREDIT_W    = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic       [         4:0] bucket_log2,
    input mem_addr_t                 base,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input mem_addr_t                 rd_addr,
    input mem_beats_t                rd_beats,
    input mem_tag_t                  rd_tag,
    input logic                      rsp_valid,
    input mem_tag_t                  rsp_tag,
    input logic                      probe_valid,
    input logic                      probe_ready,
    input ctl_req_t                  probe_req,
    input logic       [   READS-1:0] in_flight,
    input logic       [CREDIT_W-1:0] credit
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  mem_addr_t table_bytes;

  assign table_bytes = mem_addr_t'(BLOCK_BYTES) << bucket_log2;

  // read slot
  a_rd_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rd_valid);
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      rd_valid && !rd_ready && rst_n
  ) |-> rd_valid && $stable(
      rd_addr
  ) && $stable(
      rd_beats
  ) && $stable(
      rd_tag
  ));
  a_rd_whole_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_beats == mem_beats_t'(BUCKET_WAYS - 1) && rd_addr[7:0] == '0);
  a_rd_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_addr - base < table_bytes);
  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_tag < mem_tag_t'(READS) && !in_flight[rd_tag[$clog2(
      READS
  )-1:0]]);
  a_rsp_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_tag < mem_tag_t'(READS) && in_flight[rsp_tag[$clog2(
      READS
  )-1:0]]);

  // probe slot
  a_probe_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !probe_valid);
  a_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      probe_valid && !probe_ready && rst_n
  ) |-> probe_valid && $stable(
      probe_req
  ));
  a_probe_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid |-> probe_req.source == SOURCE_AGE_PROBE);
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(PROBE_DEPTH));

endmodule

bind cro_age_sweep cro_age_sweep_chk #(
    .PROBE_DEPTH(PROBE_DEPTH),
    .READS      (READS),
    .CREDIT_W   (CREDIT_W)
) u_cro_age_sweep_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bucket_log2(cfg.bucket_log2),
    .base       (cfg.base_flow_table),
    .rd_valid   (rd.req_valid),
    .rd_ready   (rd.req_ready),
    .rd_addr    (rd.req_addr),
    .rd_beats   (rd.req_beats),
    .rd_tag     (rd.req_tag),
    .rsp_valid  (rd.rsp_valid),
    .rsp_tag    (rd.rsp_tag),
    .probe_valid(probe.valid),
    .probe_ready(probe.ready),
    .probe_req  (probe.req),
    .in_flight  (in_flight),
    .credit     (credit)
);
