module tb_cro_lookup
  import cro_pkg::*;
#(
    parameter int STATS = 4 + REASONS
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input time_t now,
    input logic desc0_valid,
    output logic desc0_ready,
    input desc_t desc0,
    output logic reread0_valid,
    input logic reread0_ready,
    output slot_t reread0_slot,
    input logic reread0_rsp_valid,
    input desc_t reread0_rsp_desc,
    input logic desc1_valid,
    output logic desc1_ready,
    input desc_t desc1,
    output logic reread1_valid,
    input logic reread1_ready,
    output slot_t reread1_slot,
    input logic reread1_rsp_valid,
    input desc_t reread1_rsp_desc,
    output logic verdict0_valid,
    input logic verdict0_ready,
    output verdict_t verdict0,
    output logic verdict1_valid,
    input logic verdict1_ready,
    output verdict_t verdict1,
    output logic notice0_valid,
    output flow_id_t notice0_flow_id,
    output logic notice0_dir,
    output logic notice0_ctx_valid,
    output logic notice0_end_of_stream,
    output logic notice0_abort,
    output logic notice1_valid,
    output flow_id_t notice1_flow_id,
    output logic notice1_dir,
    output logic notice1_ctx_valid,
    output logic notice1_end_of_stream,
    output logic notice1_abort,
    input logic req0_valid,
    output logic req0_ready,
    input ctl_req_t req0,
    input logic req1_valid,
    output logic req1_ready,
    input ctl_req_t req1,
    input logic req2_valid,
    output logic req2_ready,
    input ctl_req_t req2,
    input logic req3_valid,
    output logic req3_ready,
    input ctl_req_t req3,
    input logic req4_valid,
    output logic req4_ready,
    input ctl_req_t req4,
    input logic req5_valid,
    output logic req5_ready,
    input ctl_req_t req5,
    input desc_t frag_desc,
    output logic seg_op_valid,
    input logic seg_op_ready,
    output seg_op_t seg_op,
    input logic seg_data_room,
    input logic seg_res_valid,
    input seg_res_t seg_res,
    output logic table_ready,
    output logic [STASH_W:0] stash_used,
    output logic [HANDLE_W:0] free_handles,
    output logic event_valid,
    output event_t event_data,
    output logic [STATS-1:0] stat_inc,
    output logic [STATS-1:0][15:0] stat_amount,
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

  localparam int FLOW_STATS = 2 + REASONS;
  localparam int FCACHE_STATS = 2;

  cro_desc_if desc_bus[PORTS] ();
  cro_req_if request_bus[6] ();
  cro_free_if chain_bus ();
  cro_lookup_if lookup_bus ();
  cro_pipe_if #(
      .CREDIT_BITS(cro_flow_pkg::CREDIT_W),
      .SPACE_BITS (cro_flow_pkg::SPACE_W)
  ) pipe_bus ();
  cro_table_if table_bus ();
  cro_tcpst_if tcpst_bus ();
  cro_wb_if wb_bus ();
  cro_verdict_if verdict_bus[PORTS] ();
  cro_notice_if notice_bus[LANES] ();
  cro_seg_if seg_bus ();
  cro_event_if event_bus ();
  cro_stat_if #(.COUNT(FLOW_STATS)) flow_stat ();
  cro_stat_if #(.COUNT(FCACHE_STATS)) fcache_stat ();
  cro_mem_rd_if rd[MEM_CLIENTS] ();
  cro_mem_wr_if wr[MEM_CLIENTS] ();
  cro_axi_if axi[PORTS] ();

  // ports
  assign desc_bus[0].valid = desc0_valid;
  assign desc0_ready = desc_bus[0].ready;
  assign desc_bus[0].desc = desc0;
  assign reread0_valid = desc_bus[0].reread_valid;
  assign desc_bus[0].reread_ready = reread0_ready;
  assign reread0_slot = desc_bus[0].reread_slot;
  assign desc_bus[0].reread_rsp_valid = reread0_rsp_valid;
  assign desc_bus[0].reread_rsp_desc = reread0_rsp_desc;
  assign desc_bus[1].valid = desc1_valid;
  assign desc1_ready = desc_bus[1].ready;
  assign desc_bus[1].desc = desc1;
  assign reread1_valid = desc_bus[1].reread_valid;
  assign desc_bus[1].reread_ready = reread1_ready;
  assign reread1_slot = desc_bus[1].reread_slot;
  assign desc_bus[1].reread_rsp_valid = reread1_rsp_valid;
  assign desc_bus[1].reread_rsp_desc = reread1_rsp_desc;

  assign verdict0_valid = verdict_bus[0].valid;
  assign verdict_bus[0].ready = verdict0_ready;
  assign verdict0 = verdict_bus[0].verdict;
  assign verdict1_valid = verdict_bus[1].valid;
  assign verdict_bus[1].ready = verdict1_ready;
  assign verdict1 = verdict_bus[1].verdict;

  assign notice0_valid = notice_bus[0].valid;
  assign notice0_flow_id = notice_bus[0].flow_id;
  assign notice0_dir = notice_bus[0].dir;
  assign notice0_ctx_valid = notice_bus[0].ctx_valid;
  assign notice0_end_of_stream = notice_bus[0].end_of_stream;
  assign notice0_abort = notice_bus[0].abort;
  assign notice1_valid = notice_bus[1].valid;
  assign notice1_flow_id = notice_bus[1].flow_id;
  assign notice1_dir = notice_bus[1].dir;
  assign notice1_ctx_valid = notice_bus[1].ctx_valid;
  assign notice1_end_of_stream = notice_bus[1].end_of_stream;
  assign notice1_abort = notice_bus[1].abort;

  // request slots
  assign request_bus[0].valid = req0_valid;
  assign req0_ready = request_bus[0].ready;
  assign request_bus[0].req = req0;
  assign request_bus[1].valid = req1_valid;
  assign req1_ready = request_bus[1].ready;
  assign request_bus[1].req = req1;
  assign request_bus[2].valid = req2_valid;
  assign req2_ready = request_bus[2].ready;
  assign request_bus[2].req = req2;
  assign request_bus[3].valid = req3_valid;
  assign req3_ready = request_bus[3].ready;
  assign request_bus[3].req = req3;
  assign request_bus[4].valid = req4_valid;
  assign req4_ready = request_bus[4].ready;
  assign request_bus[4].req = req4;
  assign request_bus[5].valid = req5_valid;
  assign req5_ready = request_bus[5].ready;
  assign request_bus[5].req = req5;

  assign seg_op_valid = seg_bus.op_valid;
  // as cro_seg does, the stand-in takes a data operation only while it shows room for it
  assign seg_bus.op_ready = seg_op_ready &&
      (seg_data_room || !(seg_bus.op.op inside {SEG_DATA, SEG_DATAGRAM}));
  assign seg_bus.delete_room = 1'b1;
  assign seg_bus.data_room = seg_data_room;
  assign seg_op = seg_bus.op;
  assign seg_bus.res_valid = seg_res_valid;
  assign seg_bus.res = seg_res;
  assign seg_bus.handle_valid = 1'b0;
  assign seg_bus.handle_id = '0;
  assign seg_bus.key_tag = '0;

  // drain counts and handle returns have no segment store behind them here
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic seg_side;
  logic age_flush_done;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  assign seg_side = ^{seg_bus.count_valid, seg_bus.count_seg_ptr, seg_bus.count_cut_count,
                      seg_bus.handle_ready, seg_bus.key, chain_bus.valid, chain_bus.kind,
                      chain_bus.ptr, age_flush_done};

  // returned fragment chains are taken at once
  assign chain_bus.ready = 1'b1;

  assign event_valid = event_bus.valid;
  assign event_data = event_bus.event_data;

  // one per reason code, then hits, misses, flows created and flows deleted
  assign stat_inc = {flow_stat.inc[REASONS+:2], fcache_stat.inc, flow_stat.inc[REASONS-1:0]};
  for (genvar r = 0; r < REASONS; r++) begin : g_reason_amount
    assign stat_amount[r] = flow_stat.amount[r];
  end
  assign stat_amount[REASONS]   = fcache_stat.amount[0];
  assign stat_amount[REASONS+1] = fcache_stat.amount[1];
  assign stat_amount[REASONS+2] = flow_stat.amount[REASONS];
  assign stat_amount[REASONS+3] = flow_stat.amount[REASONS+1];

  // unused dram clients
  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_idle
    if (c != CLIENT_FCACHE && c != CLIENT_TABLE && c != CLIENT_HANDLE_STACK) begin : g_tie
      assign rd[c].req_valid = 1'b0;
      assign rd[c].req_addr  = '0;
      assign rd[c].req_beats = '0;
      assign rd[c].req_tag   = '0;
      assign wr[c].req_valid = 1'b0;
      assign wr[c].req_addr  = '0;
      assign wr[c].req_data  = '0;
      assign wr[c].req_strb  = '0;
      assign wr[c].req_ack   = 1'b0;
      assign wr[c].req_tag   = '0;
    end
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

  cro_flow u_flow (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .desc           (desc_bus),
      .request        (request_bus),
      .frag_desc      (frag_desc),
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
      .event_out      (event_bus),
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
      .rst_n         (rst_n),
      .cfg           (cfg),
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
      .rst_n(rst_n),
      .cfg  (cfg),
      .port (tcpst_bus)
  );

  // dram statistics, read by a testbench through the hierarchy
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORTS-1:0] mem_read_issued;
  wire [PORTS-1:0] mem_write_issued;
  wire [PORTS-1:0] mem_read_stall;
  wire [PORTS-1:0] mem_write_stall;
  wire [PORTS-1:0][1:0] mem_error;
  wire [PORTS-1:0][$clog2(READS_IN_FLIGHT+1)-1:0] mem_reads_in_flight;
  wire [PORTS-1:0][$clog2(READS_IN_FLIGHT+1)-1:0] mem_writes_in_flight;
  /* verilator lint_on UNUSEDSIGNAL */

  cro_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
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

endmodule
