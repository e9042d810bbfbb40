module tb_cro_mem
  import cro_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MEM_CLIENTS-1:0] rd_req_valid,
    output logic [MEM_CLIENTS-1:0] rd_req_ready,
    input logic [MEM_CLIENTS-1:0][MEM_ADDR_W-1:0] rd_req_addr,
    input logic [MEM_CLIENTS-1:0][MEM_BEATS_W-1:0] rd_req_beats,
    input logic [MEM_CLIENTS-1:0][MEM_TAG_W-1:0] rd_req_tag,
    output logic [MEM_CLIENTS-1:0] rd_rsp_valid,
    output logic [MEM_CLIENTS-1:0][DATA_W-1:0] rd_rsp_data,
    output logic [MEM_CLIENTS-1:0][MEM_TAG_W-1:0] rd_rsp_tag,
    output logic [MEM_CLIENTS-1:0] rd_rsp_last,
    input logic [MEM_CLIENTS-1:0] wr_req_valid,
    output logic [MEM_CLIENTS-1:0] wr_req_ready,
    input logic [MEM_CLIENTS-1:0][MEM_ADDR_W-1:0] wr_req_addr,
    input logic [MEM_CLIENTS-1:0][DATA_W-1:0] wr_req_data,
    input logic [MEM_CLIENTS-1:0][KEEP_W-1:0] wr_req_strb,
    input logic [MEM_CLIENTS-1:0] wr_req_ack,
    input logic [MEM_CLIENTS-1:0][MEM_TAG_W-1:0] wr_req_tag,
    output logic [MEM_CLIENTS-1:0] wr_rsp_valid,
    output logic [MEM_CLIENTS-1:0][MEM_TAG_W-1:0] wr_rsp_tag,
    output logic [MEM_ID_W-1:0] m0_axi_awid,
    output logic [MEM_ADDR_W-1:0] m0_axi_awaddr,
    output logic [7:0] m0_axi_awlen,
    output logic [2:0] m0_axi_awsize,
    output logic [1:0] m0_axi_awburst,
    output logic m0_axi_awvalid,
    input logic m0_axi_awready,
    output logic [DATA_W-1:0] m0_axi_wdata,
    output logic [KEEP_W-1:0] m0_axi_wstrb,
    output logic m0_axi_wlast,
    output logic m0_axi_wvalid,
    input logic m0_axi_wready,
    input logic [MEM_ID_W-1:0] m0_axi_bid,
    input logic [1:0] m0_axi_bresp,
    input logic m0_axi_bvalid,
    output logic m0_axi_bready,
    output logic [MEM_ID_W-1:0] m0_axi_arid,
    output logic [MEM_ADDR_W-1:0] m0_axi_araddr,
    output logic [7:0] m0_axi_arlen,
    output logic [2:0] m0_axi_arsize,
    output logic [1:0] m0_axi_arburst,
    output logic m0_axi_arvalid,
    input logic m0_axi_arready,
    input logic [MEM_ID_W-1:0] m0_axi_rid,
    input logic [DATA_W-1:0] m0_axi_rdata,
    input logic [1:0] m0_axi_rresp,
    input logic m0_axi_rlast,
    input logic m0_axi_rvalid,
    output logic m0_axi_rready,
    output logic [MEM_ID_W-1:0] m1_axi_awid,
    output logic [MEM_ADDR_W-1:0] m1_axi_awaddr,
    output logic [7:0] m1_axi_awlen,
    output logic [2:0] m1_axi_awsize,
    output logic [1:0] m1_axi_awburst,
    output logic m1_axi_awvalid,
    input logic m1_axi_awready,
    output logic [DATA_W-1:0] m1_axi_wdata,
    output logic [KEEP_W-1:0] m1_axi_wstrb,
    output logic m1_axi_wlast,
    output logic m1_axi_wvalid,
    input logic m1_axi_wready,
    input logic [MEM_ID_W-1:0] m1_axi_bid,
    input logic [1:0] m1_axi_bresp,
    input logic m1_axi_bvalid,
    output logic m1_axi_bready,
    output logic [MEM_ID_W-1:0] m1_axi_arid,
    output logic [MEM_ADDR_W-1:0] m1_axi_araddr,
    output logic [7:0] m1_axi_arlen,
    output logic [2:0] m1_axi_arsize,
    output logic [1:0] m1_axi_arburst,
    output logic m1_axi_arvalid,
    input logic m1_axi_arready,
    input logic [MEM_ID_W-1:0] m1_axi_rid,
    input logic [DATA_W-1:0] m1_axi_rdata,
    input logic [1:0] m1_axi_rresp,
    input logic m1_axi_rlast,
    input logic m1_axi_rvalid,
    output logic m1_axi_rready
);

  cro_mem_rd_if rd[MEM_CLIENTS] ();
  cro_mem_wr_if wr[MEM_CLIENTS] ();
  cro_axi_if axi[PORTS] ();

  // statistics, read by the testbench through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORTS-1:0] stat_read_issued;
  wire [PORTS-1:0] stat_write_issued;
  wire [PORTS-1:0] stat_read_stall;
  wire [PORTS-1:0] stat_write_stall;
  wire [PORTS-1:0][1:0] stat_error;
  wire [PORTS-1:0][$clog2(READS_IN_FLIGHT+1)-1:0] reads_in_flight;
  wire [PORTS-1:0][$clog2(READS_IN_FLIGHT+1)-1:0] writes_in_flight;
  /* verilator lint_on UNUSEDSIGNAL */

  // client channels
  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_client

    assign rd[c].req_valid = rd_req_valid[c];
    assign rd_req_ready[c] = rd[c].req_ready;
    assign rd[c].req_addr  = rd_req_addr[c];
    assign rd[c].req_beats = rd_req_beats[c];
    assign rd[c].req_tag   = rd_req_tag[c];
    assign rd_rsp_valid[c] = rd[c].rsp_valid;
    assign rd_rsp_data[c]  = rd[c].rsp_data;
    assign rd_rsp_tag[c]   = rd[c].rsp_tag;
    assign rd_rsp_last[c]  = rd[c].rsp_last;

    assign wr[c].req_valid = wr_req_valid[c];
    assign wr_req_ready[c] = wr[c].req_ready;
    assign wr[c].req_addr  = wr_req_addr[c];
    assign wr[c].req_data  = wr_req_data[c];
    assign wr[c].req_strb  = wr_req_strb[c];
    assign wr[c].req_ack   = wr_req_ack[c];
    assign wr[c].req_tag   = wr_req_tag[c];
    assign wr_rsp_valid[c] = wr[c].rsp_valid;
    assign wr_rsp_tag[c]   = wr[c].rsp_tag;
  end

  // axi port 0
  assign m0_axi_awid = axi[0].awid;
  assign m0_axi_awaddr = axi[0].awaddr;
  assign m0_axi_awlen = axi[0].awlen;
  assign m0_axi_awsize = axi[0].awsize;
  assign m0_axi_awburst = axi[0].awburst;
  assign m0_axi_awvalid = axi[0].awvalid;
  assign axi[0].awready = m0_axi_awready;
  assign m0_axi_wdata = axi[0].wdata;
  assign m0_axi_wstrb = axi[0].wstrb;
  assign m0_axi_wlast = axi[0].wlast;
  assign m0_axi_wvalid = axi[0].wvalid;
  assign axi[0].wready = m0_axi_wready;
  assign axi[0].bid = m0_axi_bid;
  assign axi[0].bresp = m0_axi_bresp;
  assign axi[0].bvalid = m0_axi_bvalid;
  assign m0_axi_bready = axi[0].bready;
  assign m0_axi_arid = axi[0].arid;
  assign m0_axi_araddr = axi[0].araddr;
  assign m0_axi_arlen = axi[0].arlen;
  assign m0_axi_arsize = axi[0].arsize;
  assign m0_axi_arburst = axi[0].arburst;
  assign m0_axi_arvalid = axi[0].arvalid;
  assign axi[0].arready = m0_axi_arready;
  assign axi[0].rid = m0_axi_rid;
  assign axi[0].rdata = m0_axi_rdata;
  assign axi[0].rresp = m0_axi_rresp;
  assign axi[0].rlast = m0_axi_rlast;
  assign axi[0].rvalid = m0_axi_rvalid;
  assign m0_axi_rready = axi[0].rready;

  // axi port 1
  assign m1_axi_awid = axi[1].awid;
  assign m1_axi_awaddr = axi[1].awaddr;
  assign m1_axi_awlen = axi[1].awlen;
  assign m1_axi_awsize = axi[1].awsize;
  assign m1_axi_awburst = axi[1].awburst;
  assign m1_axi_awvalid = axi[1].awvalid;
  assign axi[1].awready = m1_axi_awready;
  assign m1_axi_wdata = axi[1].wdata;
  assign m1_axi_wstrb = axi[1].wstrb;
  assign m1_axi_wlast = axi[1].wlast;
  assign m1_axi_wvalid = axi[1].wvalid;
  assign axi[1].wready = m1_axi_wready;
  assign axi[1].bid = m1_axi_bid;
  assign axi[1].bresp = m1_axi_bresp;
  assign axi[1].bvalid = m1_axi_bvalid;
  assign m1_axi_bready = axi[1].bready;
  assign m1_axi_arid = axi[1].arid;
  assign m1_axi_araddr = axi[1].araddr;
  assign m1_axi_arlen = axi[1].arlen;
  assign m1_axi_arsize = axi[1].arsize;
  assign m1_axi_arburst = axi[1].arburst;
  assign m1_axi_arvalid = axi[1].arvalid;
  assign axi[1].arready = m1_axi_arready;
  assign axi[1].rid = m1_axi_rid;
  assign axi[1].rdata = m1_axi_rdata;
  assign axi[1].rresp = m1_axi_rresp;
  assign axi[1].rlast = m1_axi_rlast;
  assign axi[1].rvalid = m1_axi_rvalid;
  assign m1_axi_rready = axi[1].rready;

  cro_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd               (rd),
      .wr               (wr),
      .axi              (axi),
      .stat_read_issued (stat_read_issued),
      .stat_write_issued(stat_write_issued),
      .stat_read_stall  (stat_read_stall),
      .stat_write_stall (stat_write_stall),
      .stat_error       (stat_error),
      .reads_in_flight  (reads_in_flight),
      .writes_in_flight (writes_in_flight)
  );

endmodule
