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

  // flat axi ports
  cro_axi_flat u_axi0 (
      .ports_on(1'b1),
      .axi     (axi[0]),
      .awid    (m0_axi_awid),
      .awaddr  (m0_axi_awaddr),
      .awlen   (m0_axi_awlen),
      .awsize  (m0_axi_awsize),
      .awburst (m0_axi_awburst),
      .awvalid (m0_axi_awvalid),
      .awready (m0_axi_awready),
      .wdata   (m0_axi_wdata),
      .wstrb   (m0_axi_wstrb),
      .wlast   (m0_axi_wlast),
      .wvalid  (m0_axi_wvalid),
      .wready  (m0_axi_wready),
      .bid     (m0_axi_bid),
      .bresp   (m0_axi_bresp),
      .bvalid  (m0_axi_bvalid),
      .bready  (m0_axi_bready),
      .arid    (m0_axi_arid),
      .araddr  (m0_axi_araddr),
      .arlen   (m0_axi_arlen),
      .arsize  (m0_axi_arsize),
      .arburst (m0_axi_arburst),
      .arvalid (m0_axi_arvalid),
      .arready (m0_axi_arready),
      .rid     (m0_axi_rid),
      .rdata   (m0_axi_rdata),
      .rresp   (m0_axi_rresp),
      .rlast   (m0_axi_rlast),
      .rvalid  (m0_axi_rvalid),
      .rready  (m0_axi_rready)
  );

  cro_axi_flat u_axi1 (
      .ports_on(1'b1),
      .axi     (axi[1]),
      .awid    (m1_axi_awid),
      .awaddr  (m1_axi_awaddr),
      .awlen   (m1_axi_awlen),
      .awsize  (m1_axi_awsize),
      .awburst (m1_axi_awburst),
      .awvalid (m1_axi_awvalid),
      .awready (m1_axi_awready),
      .wdata   (m1_axi_wdata),
      .wstrb   (m1_axi_wstrb),
      .wlast   (m1_axi_wlast),
      .wvalid  (m1_axi_wvalid),
      .wready  (m1_axi_wready),
      .bid     (m1_axi_bid),
      .bresp   (m1_axi_bresp),
      .bvalid  (m1_axi_bvalid),
      .bready  (m1_axi_bready),
      .arid    (m1_axi_arid),
      .araddr  (m1_axi_araddr),
      .arlen   (m1_axi_arlen),
      .arsize  (m1_axi_arsize),
      .arburst (m1_axi_arburst),
      .arvalid (m1_axi_arvalid),
      .arready (m1_axi_arready),
      .rid     (m1_axi_rid),
      .rdata   (m1_axi_rdata),
      .rresp   (m1_axi_rresp),
      .rlast   (m1_axi_rlast),
      .rvalid  (m1_axi_rvalid),
      .rready  (m1_axi_rready)
  );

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
