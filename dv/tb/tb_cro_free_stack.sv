module tb_cro_free_stack
  import cro_pkg::*;
#(
    parameter int PTR_W       = 8,
    parameter int CACHE_DEPTH = 64,
    parameter int REFILL_LOW  = 16,
    parameter int SPILL_HIGH  = 48,
    parameter int TAG_BASE    = 5
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [  PTR_W:0] cfg_count,
    input  mem_addr_t              cfg_base,
    input  logic                   init,
    output logic                   alloc_valid,
    input  logic                   alloc_ready,
    output logic       [PTR_W-1:0] alloc_ptr,
    input  logic                   free_valid,
    output logic                   free_ready,
    input  logic       [PTR_W-1:0] free_ptr,
    output logic       [  PTR_W:0] free_count,
    output logic                   empty,
    output logic                   rd_req_valid,
    input  logic                   rd_req_ready,
    output mem_addr_t              rd_req_addr,
    output mem_beats_t             rd_req_beats,
    output mem_tag_t               rd_req_tag,
    input  logic                   rd_rsp_valid,
    input  data_t                  rd_rsp_data,
    input  mem_tag_t               rd_rsp_tag,
    input  logic                   rd_rsp_last,
    output logic                   wr_req_valid,
    input  logic                   wr_req_ready,
    output mem_addr_t              wr_req_addr,
    output data_t                  wr_req_data,
    output keep_t                  wr_req_strb,
    output logic                   wr_req_ack,
    output mem_tag_t               wr_req_tag,
    input  logic                   wr_rsp_valid,
    input  mem_tag_t               wr_rsp_tag
);

  cro_mem_rd_if mem_rd ();
  cro_mem_wr_if mem_wr ();

  assign rd_req_valid     = mem_rd.req_valid;
  assign rd_req_addr      = mem_rd.req_addr;
  assign rd_req_beats     = mem_rd.req_beats;
  assign rd_req_tag       = mem_rd.req_tag;
  assign mem_rd.req_ready = rd_req_ready;
  assign mem_rd.rsp_valid = rd_rsp_valid;
  assign mem_rd.rsp_data  = rd_rsp_data;
  assign mem_rd.rsp_tag   = rd_rsp_tag;
  assign mem_rd.rsp_last  = rd_rsp_last;

  assign wr_req_valid     = mem_wr.req_valid;
  assign wr_req_addr      = mem_wr.req_addr;
  assign wr_req_data      = mem_wr.req_data;
  assign wr_req_strb      = mem_wr.req_strb;
  assign wr_req_ack       = mem_wr.req_ack;
  assign wr_req_tag       = mem_wr.req_tag;
  assign mem_wr.req_ready = wr_req_ready;
  assign mem_wr.rsp_valid = wr_rsp_valid;
  assign mem_wr.rsp_tag   = wr_rsp_tag;

  cro_free_stack #(
      .PTR_W      (PTR_W),
      .CACHE_DEPTH(CACHE_DEPTH),
      .REFILL_LOW (REFILL_LOW),
      .SPILL_HIGH (SPILL_HIGH),
      .TAG_BASE   (TAG_BASE)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_count  (cfg_count),
      .cfg_base   (cfg_base),
      .init       (init),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_ptr  (alloc_ptr),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_ptr   (free_ptr),
      .free_count (free_count),
      .empty      (empty),
      .mem_rd     (mem_rd.client),
      .mem_wr     (mem_wr.client)
  );

endmodule
