module cro_buf_share (
    input logic clk,
    input logic rst_n,

    cro_mem_rd_if.mem    array_rd,
    cro_mem_wr_if.mem    array_wr,
    cro_mem_rd_if.mem    node_rd,
    cro_mem_wr_if.mem    node_wr,
    cro_mem_rd_if.client mem_rd,
    cro_mem_wr_if.client mem_wr
);

  logic rd_pick;
  logic rd_hold;
  logic rd_owner;
  logic rd_first;
  logic wr_pick;
  logic wr_hold;
  logic wr_owner;
  logic wr_first;

  // keep the winner until its request is taken, so the request stays stable
  assign rd_pick = rd_hold ? rd_owner :
      ((rd_first ? node_rd.req_valid : array_rd.req_valid) ? rd_first : !rd_first);
  assign wr_pick = wr_hold ? wr_owner :
      ((wr_first ? node_wr.req_valid : array_wr.req_valid) ? wr_first : !wr_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hold  <= 1'b0;
      rd_first <= 1'b0;
      wr_hold  <= 1'b0;
      wr_first <= 1'b0;
    end else begin
      rd_hold <= mem_rd.req_valid && !mem_rd.req_ready;
      wr_hold <= mem_wr.req_valid && !mem_wr.req_ready;
      if (mem_rd.req_valid && mem_rd.req_ready) begin
        rd_first <= !rd_pick;
      end
      if (mem_wr.req_valid && mem_wr.req_ready) begin
        wr_first <= !wr_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_owner <= rd_pick;
    wr_owner <= wr_pick;
  end

  // reads, node stack when picked
  assign mem_rd.req_valid   = rd_pick ? node_rd.req_valid : array_rd.req_valid;
  assign mem_rd.req_addr    = rd_pick ? node_rd.req_addr : array_rd.req_addr;
  assign mem_rd.req_beats   = rd_pick ? node_rd.req_beats : array_rd.req_beats;
  assign mem_rd.req_tag     = rd_pick ? node_rd.req_tag : array_rd.req_tag;
  assign array_rd.req_ready = mem_rd.req_ready && !rd_pick;
  assign node_rd.req_ready  = mem_rd.req_ready && rd_pick;

  // both stacks see every response and keep those with their own tag
  assign array_rd.rsp_valid = mem_rd.rsp_valid;
  assign array_rd.rsp_data  = mem_rd.rsp_data;
  assign array_rd.rsp_tag   = mem_rd.rsp_tag;
  assign array_rd.rsp_last  = mem_rd.rsp_last;
  assign node_rd.rsp_valid  = mem_rd.rsp_valid;
  assign node_rd.rsp_data   = mem_rd.rsp_data;
  assign node_rd.rsp_tag    = mem_rd.rsp_tag;
  assign node_rd.rsp_last   = mem_rd.rsp_last;

  // writes
  assign mem_wr.req_valid   = wr_pick ? node_wr.req_valid : array_wr.req_valid;
  assign mem_wr.req_addr    = wr_pick ? node_wr.req_addr : array_wr.req_addr;
  assign mem_wr.req_data    = wr_pick ? node_wr.req_data : array_wr.req_data;
  assign mem_wr.req_strb    = wr_pick ? node_wr.req_strb : array_wr.req_strb;
  assign mem_wr.req_ack     = wr_pick ? node_wr.req_ack : array_wr.req_ack;
  assign mem_wr.req_tag     = wr_pick ? node_wr.req_tag : array_wr.req_tag;
  assign array_wr.req_ready = mem_wr.req_ready && !wr_pick;
  assign node_wr.req_ready  = mem_wr.req_ready && wr_pick;

  assign array_wr.rsp_valid = mem_wr.rsp_valid;
  assign array_wr.rsp_tag   = mem_wr.rsp_tag;
  assign node_wr.rsp_valid  = mem_wr.rsp_valid;
  assign node_wr.rsp_tag    = mem_wr.rsp_tag;

endmodule
