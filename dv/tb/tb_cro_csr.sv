module tb_cro_csr
  import cro_pkg::*;
  import cro_csr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic    [  CSR_ADDR_W-1:0]       s_csr_awaddr,
    input  logic    [             2:0]       s_csr_awprot,
    input  logic                             s_csr_awvalid,
    output logic                             s_csr_awready,
    input  logic    [  CSR_DATA_W-1:0]       s_csr_wdata,
    input  logic    [CSR_DATA_W/8-1:0]       s_csr_wstrb,
    input  logic                             s_csr_wvalid,
    output logic                             s_csr_wready,
    output logic    [             1:0]       s_csr_bresp,
    output logic                             s_csr_bvalid,
    input  logic                             s_csr_bready,
    input  logic    [  CSR_ADDR_W-1:0]       s_csr_araddr,
    input  logic    [             2:0]       s_csr_arprot,
    input  logic                             s_csr_arvalid,
    output logic                             s_csr_arready,
    output logic    [  CSR_DATA_W-1:0]       s_csr_rdata,
    output logic    [             1:0]       s_csr_rresp,
    output logic                             s_csr_rvalid,
    input  logic                             s_csr_rready,
    output logic                             irq,
    output cfg_t                             cfg,
    input  status_t                          status,
    input  logic    [             7:0]       event_valid,
    input  event_t  [             7:0]       event_data,
    input  logic    [       STATS-1:0]       stat_inc,
    input  logic    [       STATS-1:0][15:0] stat_amount
);

  localparam int EVENT_SOURCES = 8;

  cro_cfg_if cfg_port ();
  cro_event_if event_port[EVENT_SOURCES] ();
  cro_stat_if #(.COUNT(STATS)) stat_port ();

  assign cfg              = cfg_port.cfg;
  assign cfg_port.status  = status;
  assign stat_port.inc    = stat_inc;
  assign stat_port.amount = stat_amount;

  for (genvar s = 0; s < EVENT_SOURCES; s++) begin : g_event
    assign event_port[s].valid      = event_valid[s];
    assign event_port[s].event_data = event_data[s];
  end

  cro_csr #(
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_csr_awaddr (s_csr_awaddr),
      .s_csr_awprot (s_csr_awprot),
      .s_csr_awvalid(s_csr_awvalid),
      .s_csr_awready(s_csr_awready),
      .s_csr_wdata  (s_csr_wdata),
      .s_csr_wstrb  (s_csr_wstrb),
      .s_csr_wvalid (s_csr_wvalid),
      .s_csr_wready (s_csr_wready),
      .s_csr_bresp  (s_csr_bresp),
      .s_csr_bvalid (s_csr_bvalid),
      .s_csr_bready (s_csr_bready),
      .s_csr_araddr (s_csr_araddr),
      .s_csr_arprot (s_csr_arprot),
      .s_csr_arvalid(s_csr_arvalid),
      .s_csr_arready(s_csr_arready),
      .s_csr_rdata  (s_csr_rdata),
      .s_csr_rresp  (s_csr_rresp),
      .s_csr_rvalid (s_csr_rvalid),
      .s_csr_rready (s_csr_rready),
      .irq          (irq),
      .cfg          (cfg_port),
      .events       (event_port),
      .stat         (stat_port)
  );

endmodule
