module cro_tre
  import cro_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   irq,
    input  logic [     DATA_W-1:0] s0_rx_tdata,
    input  logic [     KEEP_W-1:0] s0_rx_tkeep,
    input  logic                   s0_rx_tlast,
    input  logic [            0:0] s0_rx_tuser,
    input  logic                   s0_rx_tvalid,
    output logic                   s0_rx_tready,
    input  logic [     DATA_W-1:0] s1_rx_tdata,
    input  logic [     KEEP_W-1:0] s1_rx_tkeep,
    input  logic                   s1_rx_tlast,
    input  logic [            0:0] s1_rx_tuser,
    input  logic                   s1_rx_tvalid,
    output logic                   s1_rx_tready,
    output logic [     DATA_W-1:0] m0_pt_tdata,
    output logic [     KEEP_W-1:0] m0_pt_tkeep,
    output logic                   m0_pt_tlast,
    output logic [  PT_USER_W-1:0] m0_pt_tuser,
    output logic                   m0_pt_tvalid,
    input  logic                   m0_pt_tready,
    output logic [     DATA_W-1:0] m1_pt_tdata,
    output logic [     KEEP_W-1:0] m1_pt_tkeep,
    output logic                   m1_pt_tlast,
    output logic [  PT_USER_W-1:0] m1_pt_tuser,
    output logic                   m1_pt_tvalid,
    input  logic                   m1_pt_tready,
    output logic [     DATA_W-1:0] m0_scan_tdata,
    output logic [     KEEP_W-1:0] m0_scan_tkeep,
    output logic                   m0_scan_tlast,
    output logic [SCAN_USER_W-1:0] m0_scan_tuser,
    output logic                   m0_scan_tvalid,
    input  logic                   m0_scan_tready,
    output logic [     DATA_W-1:0] m1_scan_tdata,
    output logic [     KEEP_W-1:0] m1_scan_tkeep,
    output logic                   m1_scan_tlast,
    output logic [SCAN_USER_W-1:0] m1_scan_tuser,
    output logic                   m1_scan_tvalid,
    input  logic                   m1_scan_tready,
    input  logic [     DATA_W-1:0] s0_ctx_tdata,
    input  logic [     KEEP_W-1:0] s0_ctx_tkeep,
    input  logic                   s0_ctx_tlast,
    input  logic [ CTX_USER_W-1:0] s0_ctx_tuser,
    input  logic                   s0_ctx_tvalid,
    output logic                   s0_ctx_tready,
    input  logic [     DATA_W-1:0] s1_ctx_tdata,
    input  logic [     KEEP_W-1:0] s1_ctx_tkeep,
    input  logic                   s1_ctx_tlast,
    input  logic [ CTX_USER_W-1:0] s1_ctx_tuser,
    input  logic                   s1_ctx_tvalid,
    output logic                   s1_ctx_tready,
    output logic [   MEM_ID_W-1:0] m0_axi_awid,
    output logic [ MEM_ADDR_W-1:0] m0_axi_awaddr,
    output logic [            7:0] m0_axi_awlen,
    output logic [            2:0] m0_axi_awsize,
    output logic [            1:0] m0_axi_awburst,
    output logic                   m0_axi_awvalid,
    input  logic                   m0_axi_awready,
    output logic [     DATA_W-1:0] m0_axi_wdata,
    output logic [     KEEP_W-1:0] m0_axi_wstrb,
    output logic                   m0_axi_wlast,
    output logic                   m0_axi_wvalid,
    input  logic                   m0_axi_wready,
    input  logic [   MEM_ID_W-1:0] m0_axi_bid,
    input  logic [            1:0] m0_axi_bresp,
    input  logic                   m0_axi_bvalid,
    output logic                   m0_axi_bready,
    output logic [   MEM_ID_W-1:0] m0_axi_arid,
    output logic [ MEM_ADDR_W-1:0] m0_axi_araddr,
    output logic [            7:0] m0_axi_arlen,
    output logic [            2:0] m0_axi_arsize,
    output logic [            1:0] m0_axi_arburst,
    output logic                   m0_axi_arvalid,
    input  logic                   m0_axi_arready,
    input  logic [   MEM_ID_W-1:0] m0_axi_rid,
    input  logic [     DATA_W-1:0] m0_axi_rdata,
    input  logic [            1:0] m0_axi_rresp,
    input  logic                   m0_axi_rlast,
    input  logic                   m0_axi_rvalid,
    output logic                   m0_axi_rready,
    output logic [   MEM_ID_W-1:0] m1_axi_awid,
    output logic [ MEM_ADDR_W-1:0] m1_axi_awaddr,
    output logic [            7:0] m1_axi_awlen,
    output logic [            2:0] m1_axi_awsize,
    output logic [            1:0] m1_axi_awburst,
    output logic                   m1_axi_awvalid,
    input  logic                   m1_axi_awready,
    output logic [     DATA_W-1:0] m1_axi_wdata,
    output logic [     KEEP_W-1:0] m1_axi_wstrb,
    output logic                   m1_axi_wlast,
    output logic                   m1_axi_wvalid,
    input  logic                   m1_axi_wready,
    input  logic [   MEM_ID_W-1:0] m1_axi_bid,
    input  logic [            1:0] m1_axi_bresp,
    input  logic                   m1_axi_bvalid,
    output logic                   m1_axi_bready,
    output logic [   MEM_ID_W-1:0] m1_axi_arid,
    output logic [ MEM_ADDR_W-1:0] m1_axi_araddr,
    output logic [            7:0] m1_axi_arlen,
    output logic [            2:0] m1_axi_arsize,
    output logic [            1:0] m1_axi_arburst,
    output logic                   m1_axi_arvalid,
    input  logic                   m1_axi_arready,
    input  logic [   MEM_ID_W-1:0] m1_axi_rid,
    input  logic [     DATA_W-1:0] m1_axi_rdata,
    input  logic [            1:0] m1_axi_rresp,
    input  logic                   m1_axi_rlast,
    input  logic                   m1_axi_rvalid,
    output logic                   m1_axi_rready,
    input  logic [ CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic [            2:0] s_csr_awprot,
    input  logic                   s_csr_awvalid,
    output logic                   s_csr_awready,
    input  logic [ CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [            3:0] s_csr_wstrb,
    input  logic                   s_csr_wvalid,
    output logic                   s_csr_wready,
    output logic [            1:0] s_csr_bresp,
    output logic                   s_csr_bvalid,
    input  logic                   s_csr_bready,
    input  logic [ CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic [            2:0] s_csr_arprot,
    input  logic                   s_csr_arvalid,
    output logic                   s_csr_arready,
    output logic [ CSR_DATA_W-1:0] s_csr_rdata,
    output logic [            1:0] s_csr_rresp,
    output logic                   s_csr_rvalid,
    input  logic                   s_csr_rready
);

  localparam int PARSE_STATS = 3 + REASONS;
  localparam int FLOW_STATS = 2 + REASONS;
  localparam int FCACHE_STATS = 2;
  localparam int EMIT_STATS = cro_emit_pkg::STATS;
  localparam int FRAG_STATS = cro_frag_pkg::FRAG_STATS;

  logic                        rst_sync_n;
  time_t                       now;
  logic  [AGE_PULSES-1:0]      age_pulse;
  logic                        table_ready;
  logic  [     STASH_W:0]      stash_used;
  logic  [    HANDLE_W:0]      free_handles;
  logic  [ BLOCK_PTR_W:0]      free_blocks;
  logic  [          21:0]      free_nodes;
  logic  [   SEG_PTR_W:0]      free_seg_arrays;
  logic                        pressure;
  logic                        age_flush_done;
  logic  [     PORTS-1:0][1:0] mem_error;
  desc_t                       frag_req_desc;
  logic  [          12:0]      frag_used;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // dram activity is observed by the testbench only
  logic  [     PORTS-1:0]      mem_read_issued;
  logic  [     PORTS-1:0]      mem_write_issued;
  logic  [     PORTS-1:0]      mem_read_stall;
  logic  [     PORTS-1:0]      mem_write_stall;
  logic  [     PORTS-1:0][7:0] mem_reads_in_flight;
  logic  [     PORTS-1:0][7:0] mem_writes_in_flight;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // reset
  cro_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_n_in(rst_n),
      .rst_n   (rst_sync_n)
  );

  // handshakes at the ports are gated with the reset input itself, so they fall in the cycle
  // rst_n falls and not one cycle later with the synchronous resets of the units
  logic ports_on;
  assign ports_on = rst_n && rst_sync_n;

  // interfaces
  cro_cfg_if cfg_bus ();
  cro_cfg_if port_cfg_bus ();
  cro_axis_if #(.USER_BITS(1)) rx[PORTS] ();
  cro_axis_if #(.USER_BITS(PT_USER_W)) pt[PORTS] ();
  cro_axis_if #(.USER_BITS(SCAN_USER_W)) scan[LANES] ();
  cro_axis_if #(.USER_BITS(CTX_USER_W)) ctx[LANES] ();
  cro_desc_if desc_bus[PORTS] ();
  cro_desc_if frag_bus[PORTS] ();
  cro_pay_if frag_pay_bus[PORTS] ();
  cro_verdict_if verdict_bus[PORTS] ();
  cro_pay_if cut_bus[PORTS] ();
  cro_pay_if store_bus[PORTS] ();
  cro_notice_if notice_bus[LANES] ();
  cro_drain_if drain_bus[LANES] ();
  cro_req_if request_bus[REQUEST_SLOTS] ();
  cro_req_if done_bus[LANES] ();
  cro_lookup_if lookup_bus ();
  cro_pipe_if #(
      .CREDIT_BITS(cro_flow_pkg::CREDIT_W),
      .SPACE_BITS (cro_flow_pkg::SPACE_W)
  ) pipe_bus ();
  cro_table_if table_bus ();
  cro_tcpst_if tcpst_bus ();
  cro_wb_if wb_bus ();
  cro_track_if track_bus ();
  cro_seg_if seg_bus ();
  cro_buf_if seg_pool_bus ();
  cro_buf_if frag_pool_bus ();
  cro_free_if seg_free_bus ();
  cro_free_if frag_free_bus ();
  cro_free_if chain_bus ();
  cro_free_if drain_free_bus[LANES] ();
  cro_stat_if #(.COUNT(cro_buf_pkg::BUF_STATS)) buf_stat ();
  cro_mem_rd_if rd[MEM_CLIENTS] ();
  cro_mem_wr_if wr[MEM_CLIENTS] ();
  cro_axi_if axi[PORTS] ();
  cro_event_if event_bus[EVENT_SOURCE_COUNT] ();
  cro_stat_if #(.COUNT(PARSE_STATS)) parse_stat[PORTS] ();
  cro_stat_if #(.COUNT(FLOW_STATS)) flow_stat ();
  cro_stat_if #(.COUNT(FCACHE_STATS)) fcache_stat ();
  cro_stat_if #(.COUNT(EMIT_STATS)) emit_stat ();
  cro_stat_if #(.COUNT(FRAG_STATS)) frag_stat ();
  cro_stat_if #(.COUNT(cro_csr_pkg::STATS)) stat_bus ();

  // ingress waits for the table clear sweep
  always_comb begin
    port_cfg_bus.cfg        = cfg_bus.cfg;
    port_cfg_bus.cfg.enable = cfg_bus.cfg.enable && table_ready;
    port_cfg_bus.status     = cfg_bus.status;
  end

  // ingress and pass-through
  assign rx[0].tdata = s0_rx_tdata;
  assign rx[0].tkeep = s0_rx_tkeep;
  assign rx[0].tlast = s0_rx_tlast;
  assign rx[0].tuser = s0_rx_tuser;
  assign rx[0].tvalid = s0_rx_tvalid && ports_on;
  assign s0_rx_tready = rx[0].tready && ports_on;
  assign rx[1].tdata = s1_rx_tdata;
  assign rx[1].tkeep = s1_rx_tkeep;
  assign rx[1].tlast = s1_rx_tlast;
  assign rx[1].tuser = s1_rx_tuser;
  assign rx[1].tvalid = s1_rx_tvalid && ports_on;
  assign s1_rx_tready = rx[1].tready && ports_on;

  assign m0_pt_tdata = pt[0].tdata;
  assign m0_pt_tkeep = pt[0].tkeep;
  assign m0_pt_tlast = pt[0].tlast;
  assign m0_pt_tuser = pt[0].tuser;
  assign m0_pt_tvalid = pt[0].tvalid && ports_on;
  assign pt[0].tready = m0_pt_tready && ports_on;
  assign m1_pt_tdata = pt[1].tdata;
  assign m1_pt_tkeep = pt[1].tkeep;
  assign m1_pt_tlast = pt[1].tlast;
  assign m1_pt_tuser = pt[1].tuser;
  assign m1_pt_tvalid = pt[1].tvalid && ports_on;
  assign pt[1].tready = m1_pt_tready && ports_on;

  // scanner lanes and context returns
  assign m0_scan_tdata = scan[0].tdata;
  assign m0_scan_tkeep = scan[0].tkeep;
  assign m0_scan_tlast = scan[0].tlast;
  assign m0_scan_tuser = scan[0].tuser;
  assign m0_scan_tvalid = scan[0].tvalid && ports_on;
  assign scan[0].tready = m0_scan_tready && ports_on;
  assign m1_scan_tdata = scan[1].tdata;
  assign m1_scan_tkeep = scan[1].tkeep;
  assign m1_scan_tlast = scan[1].tlast;
  assign m1_scan_tuser = scan[1].tuser;
  assign m1_scan_tvalid = scan[1].tvalid && ports_on;
  assign scan[1].tready = m1_scan_tready && ports_on;

  assign ctx[0].tdata = s0_ctx_tdata;
  assign ctx[0].tkeep = s0_ctx_tkeep;
  assign ctx[0].tlast = s0_ctx_tlast;
  assign ctx[0].tuser = s0_ctx_tuser;
  assign ctx[0].tvalid = s0_ctx_tvalid && ports_on;
  assign s0_ctx_tready = ctx[0].tready && ports_on;
  assign ctx[1].tdata = s1_ctx_tdata;
  assign ctx[1].tkeep = s1_ctx_tkeep;
  assign ctx[1].tlast = s1_ctx_tlast;
  assign ctx[1].tuser = s1_ctx_tuser;
  assign ctx[1].tvalid = s1_ctx_tvalid && ports_on;
  assign s1_ctx_tready = ctx[1].tready && ports_on;

  // dram ports
  cro_axi_flat u_axi0 (
      .ports_on(ports_on),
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
      .ports_on(ports_on),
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

  // ports
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    cro_parse #(
        .PORT        (p),
        .FRAG_PAYLOAD(1'b1)
    ) u_parse (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .cfg      (port_cfg_bus),
        .rx       (rx[p]),
        .pt       (pt[p]),
        .desc     (desc_bus[p]),
        .frag     (frag_bus[p]),
        .frag_pay (frag_pay_bus[p]),
        .verdict  (verdict_bus[p]),
        .cut      (cut_bus[p]),
        .store    (store_bus[p]),
        .event_out(event_bus[EVENT_PARSE0+p]),
        .stat     (parse_stat[p])
    );
  end

  // time base
  cro_age u_age (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .cfg  (cfg_bus.cfg),
      .now  (now)
  );

  // background sweep and pressure flush
  cro_age_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .cfg        (cfg_bus.cfg),
      .table_ready(table_ready),
      .now        (now),
      .rd         (rd[CLIENT_SWEEP]),
      .probe      (request_bus[REQUEST_AGE_PROBE]),
      .bucket_read(age_pulse[AGE_BUCKET_READ]),
      .probe_sent (age_pulse[AGE_PROBE_SENT])
  );

  cro_age_track u_track (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .track     (track_bus),
      .pressure  (pressure),
      .flush     (request_bus[REQUEST_AGE_FLUSH]),
      .flush_done(age_flush_done),
      .flush_sent(age_pulse[AGE_FLUSH_SENT])
  );

  // lookup pipeline
  cro_flow u_flow (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg            (cfg_bus.cfg),
      .desc           (desc_bus),
      .request        (request_bus),
      .frag_desc      (frag_req_desc),
      .chain_return   (chain_bus),
      .lookup         (lookup_bus),
      .pipe           (pipe_bus),
      .table_port     (table_bus),
      .tcpst_in_valid (tcpst_bus.in_valid),
      .tcpst_out_valid(tcpst_bus.out_valid),
      .tcpst_out_data (tcpst_bus.out_data),
      .writeback      (wb_bus),
      .verdict        (verdict_bus),
      .notice         (notice_bus),
      .seg            (seg_bus),
      .table_rd       (rd[CLIENT_TABLE]),
      .table_wr       (wr[CLIENT_TABLE]),
      .handle_rd      (rd[CLIENT_HANDLE_STACK]),
      .handle_wr      (wr[CLIENT_HANDLE_STACK]),
      .event_out      (event_bus[EVENT_PIPE]),
      .stat           (flow_stat),
      .table_ready    (table_ready),
      .stash_used     (stash_used),
      .free_handles   (free_handles),
      .age_flush_done (age_flush_done)
  );

  cro_fcache #(
      .SPACE_W(cro_flow_pkg::SPACE_W)
  ) u_fcache (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg           (cfg_bus.cfg),
      .now           (now),
      .lookup        (lookup_bus),
      .pipe          (pipe_bus),
      .table_port    (table_bus),
      .tcpst_in_valid(tcpst_bus.in_valid),
      .tcpst_in_data (tcpst_bus.in_data),
      .writeback     (wb_bus),
      .mem_rd        (rd[CLIENT_FCACHE]),
      .mem_wr        (wr[CLIENT_FCACHE]),
      .stat          (fcache_stat)
  );

  cro_tcpst u_tcpst (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .cfg  (cfg_bus.cfg),
      .port (tcpst_bus)
  );

  // scanner delivery
  cro_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .cfg       (cfg_bus.cfg),
      .cut       (cut_bus),
      .notice    (notice_bus),
      .drain     (drain_bus),
      .scan      (scan),
      .ctx       (ctx),
      .done      (done_bus),
      .drain_rd  (rd[CLIENT_DRAIN0:CLIENT_DRAIN1]),
      .drain_free(drain_free_bus),
      .mem_rd    (rd[CLIENT_CONTEXT]),
      .mem_wr    (wr[CLIENT_CONTEXT]),
      .event_out (event_bus[EVENT_EMIT]),
      .stat      (emit_stat)
  );

  // out-of-order buffering
  cro_seg u_seg (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .cfg      (cfg_bus.cfg),
      .seg      (seg_bus),
      .store    (store_bus),
      .pool     (seg_pool_bus),
      .free     (seg_free_bus),
      .drain    (drain_bus),
      .track    (track_bus),
      .array_rd (rd[CLIENT_SEG]),
      .array_wr (wr[CLIENT_SEG]),
      .store_rd (rd[CLIENT_STORE0:CLIENT_STORE1]),
      .store_wr (wr[CLIENT_STORE0:CLIENT_STORE1]),
      .event_out(event_bus[EVENT_SEG])
  );

  cro_buf u_buf (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg            (cfg_bus.cfg),
      .seg_buf        (seg_pool_bus),
      .frag_buf       (frag_pool_bus),
      .seg_free       (seg_free_bus),
      .frag_free      (frag_free_bus),
      .drain_free     (drain_free_bus),
      .block_rd       (rd[CLIENT_BLOCK_STACK]),
      .block_wr       (wr[CLIENT_BLOCK_STACK]),
      .seg_stack_rd   (rd[CLIENT_SEG_STACK]),
      .seg_stack_wr   (wr[CLIENT_SEG_STACK]),
      .event_out      (event_bus[EVENT_BUF]),
      .stat           (buf_stat),
      .free_blocks    (free_blocks),
      .free_nodes     (free_nodes),
      .free_seg_arrays(free_seg_arrays),
      .pressure       (pressure)
  );

  // fragment reassembly
  cro_frag u_frag (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cfg         (cfg_bus),
      .now         (now),
      .frag        (frag_bus),
      .frag_pay    (frag_pay_bus),
      .frag_buf    (frag_pool_bus),
      .frag_free   (frag_free_bus),
      .rd          (rd[CLIENT_FRAG]),
      .wr          (wr[CLIENT_FRAG]),
      .req         (request_bus[REQUEST_FRAG]),
      .req_desc    (frag_req_desc),
      .chain_return(chain_bus),
      .event_out   (event_bus[EVENT_FRAG]),
      .stat        (frag_stat),
      .frag_used   (frag_used)
  );

  // dram access
  cro_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .rd               (rd),
      .wr               (wr),
      .axi              (axi),
      .stat_read_issued (mem_read_issued),
      .stat_write_issued(mem_write_issued),
      .stat_read_stall  (mem_read_stall),
      .stat_write_stall (mem_write_stall),
      .stat_error       (mem_error),
      .reads_in_flight  (mem_reads_in_flight),
      .writes_in_flight (mem_writes_in_flight)
  );

  // registers
  logic csr_awvalid;
  logic csr_awready;
  logic csr_wvalid;
  logic csr_wready;
  logic csr_bvalid;
  logic csr_bready;
  logic csr_arvalid;
  logic csr_arready;
  logic csr_rvalid;
  logic csr_rready;

  assign csr_awvalid   = s_csr_awvalid && ports_on;
  assign s_csr_awready = csr_awready && ports_on;
  assign csr_wvalid    = s_csr_wvalid && ports_on;
  assign s_csr_wready  = csr_wready && ports_on;
  assign s_csr_bvalid  = csr_bvalid && ports_on;
  assign csr_bready    = s_csr_bready && ports_on;
  assign csr_arvalid   = s_csr_arvalid && ports_on;
  assign s_csr_arready = csr_arready && ports_on;
  assign s_csr_rvalid  = csr_rvalid && ports_on;
  assign csr_rready    = s_csr_rready && ports_on;

  cro_csr #(
      .EVENT_SOURCES(EVENT_SOURCE_COUNT)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .s_csr_awaddr (s_csr_awaddr),
      .s_csr_awprot (s_csr_awprot),
      .s_csr_awvalid(csr_awvalid),
      .s_csr_awready(csr_awready),
      .s_csr_wdata  (s_csr_wdata),
      .s_csr_wstrb  (s_csr_wstrb),
      .s_csr_wvalid (csr_wvalid),
      .s_csr_wready (csr_wready),
      .s_csr_bresp  (s_csr_bresp),
      .s_csr_bvalid (csr_bvalid),
      .s_csr_bready (csr_bready),
      .s_csr_araddr (s_csr_araddr),
      .s_csr_arprot (s_csr_arprot),
      .s_csr_arvalid(csr_arvalid),
      .s_csr_arready(csr_arready),
      .s_csr_rdata  (s_csr_rdata),
      .s_csr_rresp  (s_csr_rresp),
      .s_csr_rvalid (csr_rvalid),
      .s_csr_rready (csr_rready),
      .irq          (irq),
      .cfg          (cfg_bus),
      .events       (event_bus),
      .stat         (stat_bus)
  );

  // statistics onto the register indices
  cro_tre_stat u_stat (
      .parse    (parse_stat),
      .flow     (flow_stat),
      .fcache   (fcache_stat),
      .emit     (emit_stat),
      .frag     (frag_stat),
      .axi_error(mem_error),
      .age      (age_pulse),
      .csr      (stat_bus)
  );

  // drain-done reports enter the lookup arbiter
  for (genvar l = 0; l < LANES; l++) begin : g_done
    assign request_bus[REQUEST_DRAIN0+l].valid = done_bus[l].valid;
    assign request_bus[REQUEST_DRAIN0+l].req   = done_bus[l].req;
    assign done_bus[l].ready                   = request_bus[REQUEST_DRAIN0+l].ready;
  end

  // unit status
  always_comb begin
    cfg_bus.status                 = '0;
    cfg_bus.status.table_ready     = table_ready;
    cfg_bus.status.stash_used      = stash_used;
    cfg_bus.status.free_handles    = free_handles;
    cfg_bus.status.free_blocks     = free_blocks;
    cfg_bus.status.free_nodes      = free_nodes;
    cfg_bus.status.free_seg_arrays = free_seg_arrays;
    cfg_bus.status.pressure        = pressure;
    cfg_bus.status.frag_used       = frag_used;
  end

  assign request_bus[REQUEST_SEG_FLUSH].valid = 1'b0;
  assign request_bus[REQUEST_SEG_FLUSH].req   = '0;

  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_idle_client
    // drain slots and the sweep only read
    if (c == CLIENT_DRAIN0 || c == CLIENT_DRAIN1 || c == CLIENT_SWEEP) begin : g_read_only
      assign wr[c].req_valid = 1'b0;
      assign wr[c].req_addr  = '0;
      assign wr[c].req_data  = '0;
      assign wr[c].req_strb  = '0;
      assign wr[c].req_ack   = 1'b0;
      assign wr[c].req_tag   = '0;
    end
  end

  assign event_bus[EVENT_AGE].valid      = 1'b0;
  assign event_bus[EVENT_AGE].event_data = '0;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // requests towards the units that are not built
  logic idle_sink;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // pool counters wait for their register slots
  assign idle_sink = ^{buf_stat.inc, buf_stat.amount};

endmodule
