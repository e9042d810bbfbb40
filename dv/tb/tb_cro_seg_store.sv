module tb_cro_seg_store
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [  MEM_ADDR_W-1:0]                  base_block_pool,
    input  logic [  MEM_ADDR_W-1:0]                  base_link_table,
    input  logic [       PORTS-1:0]                  store_valid,
    output logic [       PORTS-1:0]                  store_ready,
    input  logic [       PORTS-1:0][     DATA_W-1:0] store_data,
    input  logic [       PORTS-1:0][     KEEP_W-1:0] store_keep,
    input  logic [       PORTS-1:0]                  store_last,
    input  logic [       PORTS-1:0][ PAY_META_W-1:0] store_meta,
    output logic                                     plan_read_valid,
    output logic [      PLAN_W-1:0]                  plan_read_plan,
    input  logic [ PLAN_HEAD_W-1:0]                  plan_read_head,
    output logic                                     item_read_valid,
    output logic [ITEM_INDEX_W-1:0]                  item_read_index,
    input  logic [ PLAN_ITEM_W-1:0]                  item_read_data,
    output logic                                     issued_valid,
    input  logic                                     issued_ready,
    output logic [      PLAN_W-1:0]                  issued_plan,
    input  logic [       PLANS-1:0]                  plan_issued,
    input  logic [  PLAN_SEQ_W-1:0]                  plan_oldest,
    // datagram plans and the frees of their chains
    input  logic [PORTS-1:0]                         gram_valid,
    output logic [PORTS-1:0]                         gram_ready,
    input  logic [PORTS-1:0][$bits(gram_job_t)-1:0]  gram_job,
    output logic                                     free_valid,
    input  logic                                     free_ready,
    output free_kind_e                               free_kind,
    output block_ptr_t                               free_ptr,
    output logic                                     event_valid,
    input  logic                                     event_ready,
    output logic [     EVENT_W-1:0]                  event_data,
    output logic [       PORTS-1:0]                  rd_req_valid,
    input  logic [       PORTS-1:0]                  rd_req_ready,
    output logic [       PORTS-1:0][ MEM_ADDR_W-1:0] rd_req_addr,
    output logic [       PORTS-1:0][MEM_BEATS_W-1:0] rd_req_beats,
    output logic [       PORTS-1:0][  MEM_TAG_W-1:0] rd_req_tag,
    input  logic [       PORTS-1:0]                  rd_rsp_valid,
    input  logic [       PORTS-1:0][     DATA_W-1:0] rd_rsp_data,
    input  logic [       PORTS-1:0][  MEM_TAG_W-1:0] rd_rsp_tag,
    input  logic [       PORTS-1:0]                  rd_rsp_last,
    output logic [       PORTS-1:0]                  wr_req_valid,
    input  logic [       PORTS-1:0]                  wr_req_ready,
    output logic [       PORTS-1:0][ MEM_ADDR_W-1:0] wr_req_addr,
    output logic [       PORTS-1:0][     DATA_W-1:0] wr_req_data,
    output logic [       PORTS-1:0][     KEEP_W-1:0] wr_req_strb,
    output logic [       PORTS-1:0]                  wr_req_ack,
    output logic [       PORTS-1:0][  MEM_TAG_W-1:0] wr_req_tag
);

  cro_pay_if store[PORTS] ();
  cro_mem_rd_if rd[PORTS] ();
  cro_mem_wr_if wr[PORTS] ();
  event_t event_out;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign store[p].valid  = store_valid[p];
    assign store_ready[p]  = store[p].ready;
    assign store[p].data   = store_data[p];
    assign store[p].keep   = store_keep[p];
    assign store[p].last   = store_last[p];
    assign store[p].meta   = store_meta[p];

    assign rd_req_valid[p] = rd[p].req_valid;
    assign rd[p].req_ready = rd_req_ready[p];
    assign rd_req_addr[p]  = rd[p].req_addr;
    assign rd_req_beats[p] = rd[p].req_beats;
    assign rd_req_tag[p]   = rd[p].req_tag;
    assign rd[p].rsp_valid = rd_rsp_valid[p];
    assign rd[p].rsp_data  = rd_rsp_data[p];
    assign rd[p].rsp_tag   = rd_rsp_tag[p];
    assign rd[p].rsp_last  = rd_rsp_last[p];

    assign wr_req_valid[p] = wr[p].req_valid;
    assign wr[p].req_ready = wr_req_ready[p];
    assign wr_req_addr[p]  = wr[p].req_addr;
    assign wr_req_data[p]  = wr[p].req_data;
    assign wr_req_strb[p]  = wr[p].req_strb;
    assign wr_req_ack[p]   = wr[p].req_ack;
    assign wr_req_tag[p]   = wr[p].req_tag;
    assign wr[p].rsp_valid = 1'b0;
    assign wr[p].rsp_tag   = '0;
  end

  typedef gram_job_t [PORTS-1:0] gram_jobs_t;

  cro_seg_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_block_pool(base_block_pool),
      .base_link_table(base_link_table),
      .store          (store),
      .gram_valid     (gram_valid),
      .gram_ready     (gram_ready),
      .gram_job       (gram_jobs_t'(gram_job)),
      .free_valid     (free_valid),
      .free_ready     (free_ready),
      .free_kind      (free_kind),
      .free_ptr       (free_ptr),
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
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_data     (event_out),
      .store_rd       (rd),
      .store_wr       (wr)
  );

  assign event_data = event_out;

endmodule
