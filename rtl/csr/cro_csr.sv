module cro_csr
  import cro_pkg::*;
  import cro_csr_pkg::*;
#(
    parameter int EVENT_SOURCES = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic             [             2:0] s_csr_awprot,
    input  logic                                s_csr_awvalid,
    output logic                                s_csr_awready,
    input  logic             [  CSR_DATA_W-1:0] s_csr_wdata,
    input  logic             [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input  logic                                s_csr_wvalid,
    output logic                                s_csr_wready,
    output logic             [             1:0] s_csr_bresp,
    output logic                                s_csr_bvalid,
    input  logic                                s_csr_bready,
    input  logic             [  CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic             [             2:0] s_csr_arprot,
    input  logic                                s_csr_arvalid,
    output logic                                s_csr_arready,
    output logic             [  CSR_DATA_W-1:0] s_csr_rdata,
    output logic             [             1:0] s_csr_rresp,
    output logic                                s_csr_rvalid,
    input  logic                                s_csr_rready,
    output logic                                irq,
           cro_cfg_if.csr                       cfg,
           cro_event_if.sink                    events       [EVENT_SOURCES],
           cro_stat_if.sink                     stat
);

  localparam int LOST_W = $clog2(EVENT_SOURCES + 1);
  localparam int AMOUNT_W = 16;
  localparam int LEVEL_W = 32;

  // bus front end
  logic write_en;
  logic [CSR_ADDR_W-1:0] write_addr;
  logic [CSR_DATA_W-1:0] write_data;
  logic [CSR_DATA_W/8-1:0] write_strb;
  logic write_error;
  logic read_en;
  logic [CSR_ADDR_W-1:0] read_addr;
  logic read_done;
  logic [CSR_DATA_W-1:0] read_data;
  logic read_error;

  cro_csr_axil u_axil (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_csr_awaddr ({s_csr_awaddr[CSR_ADDR_W-1:2], 2'b00}),
      .s_csr_awvalid(s_csr_awvalid),
      .s_csr_awready(s_csr_awready),
      .s_csr_wdata  (s_csr_wdata),
      .s_csr_wstrb  (s_csr_wstrb),
      .s_csr_wvalid (s_csr_wvalid),
      .s_csr_wready (s_csr_wready),
      .s_csr_bresp  (s_csr_bresp),
      .s_csr_bvalid (s_csr_bvalid),
      .s_csr_bready (s_csr_bready),
      .s_csr_araddr ({s_csr_araddr[CSR_ADDR_W-1:2], 2'b00}),
      .s_csr_arvalid(s_csr_arvalid),
      .s_csr_arready(s_csr_arready),
      .s_csr_rdata  (s_csr_rdata),
      .s_csr_rresp  (s_csr_rresp),
      .s_csr_rvalid (s_csr_rvalid),
      .s_csr_rready (s_csr_rready),
      .write_en     (write_en),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .write_strb   (write_strb),
      .write_error  (write_error),
      .read_en      (read_en),
      .read_addr    (read_addr),
      .read_done    (read_done),
      .read_data    (read_data),
      .read_error   (read_error)
  );

  // unit status, registered once
  status_t status_q;

  always_ff @(posedge clk) begin
    status_q <= cfg.status;
  end

  // event queue
  logic [EVENT_SOURCES-1:0] event_valid;
  event_t [EVENT_SOURCES-1:0] event_data;
  logic event_pop;
  logic event_pop_taken;
  logic [CSR_EVENT_COUNT_W-1:0] event_count;
  logic [LOST_W-1:0] event_accepted;
  logic [LOST_W-1:0] event_lost;
  event_t event_popped;

  for (genvar s = 0; s < EVENT_SOURCES; s++) begin : g_event
    assign event_valid[s] = events[s].valid;
    assign event_data[s]  = events[s].event_data;
  end

  cro_csr_events #(
      .SOURCES(EVENT_SOURCES)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_valid),
      .in_data  (event_data),
      .pop      (event_pop),
      .count    (event_count),
      .accepted (event_accepted),
      .lost     (event_lost),
      .pop_taken(event_pop_taken),
      .popped   (event_popped)
  );

  // register file
  logic [CSR_DATA_W-1:0] regs_read_data;
  logic regs_read_error;
  logic [CSR_INT_W-1:0] int_status;
  logic [CSR_INT_W-1:0] int_mask;

  cro_csr_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (write_en),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .write_strb  (write_strb),
      .write_error (write_error),
      .read_en     (read_en),
      .read_addr   (read_addr),
      .read_data   (regs_read_data),
      .read_error  (regs_read_error),
      .event_pop   (event_pop),
      .table_ready (status_q.table_ready),
      .pressure    (status_q.pressure),
      .event_count (event_count),
      .event_popped(event_popped),
      .event_lost  (event_lost != '0),
      .cfg         (cfg.cfg),
      .int_status  (int_status),
      .int_mask    (int_mask),
      .irq         (irq)
  );

  // counters, with event losses counted here and gauges taken from status
  logic [STATS-1:0] count_inc;
  logic [STATS-1:0][AMOUNT_W-1:0] count_amount;
  logic [STATS-1:0][LEVEL_W-1:0] count_level;
  logic stat_read;
  logic [CSR_DATA_W-1:0] stat_read_data;
  logic stat_read_error;

  always_comb begin
    count_inc                          = stat.inc;
    count_amount                       = stat.amount;
    count_inc[STAT_EVENT_OVERFLOWS]    = event_lost != '0;
    count_amount[STAT_EVENT_OVERFLOWS] = AMOUNT_W'(event_lost);
    count_level                        = '0;
    count_level[STAT_STASH_OCCUPANCY]  = LEVEL_W'(status_q.stash_used);
    count_level[STAT_FREE_BLOCKS]      = LEVEL_W'(status_q.free_blocks);
    count_level[STAT_FREE_NODES]       = LEVEL_W'(status_q.free_nodes);
    count_level[STAT_FREE_SEG_ARRAYS]  = LEVEL_W'(status_q.free_seg_arrays);
  end

  assign stat_read = (read_addr >= CSR_STATS) && (read_addr < CSR_MAP_END);

  cro_csr_counters u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc       (count_inc),
      .amount    (count_amount),
      .level     (count_level),
      .read_en   (read_en && stat_read),
      .read_index(read_addr[3+:STAT_W]),
      .read_high (read_addr[2]),
      .read_data (stat_read_data),
      .read_error(stat_read_error)
  );

  // read return, two cycles after the read is performed
  logic [1:0] read_stage;
  logic read_stat_q;
  logic [CSR_DATA_W-1:0] regs_read_data_q;
  logic regs_read_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage <= '0;
    end else begin
      read_stage <= {read_stage[0], read_en};
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_stat_q       <= stat_read;
      regs_read_data_q  <= regs_read_data;
      regs_read_error_q <= regs_read_error;
    end
  end

  assign read_done  = read_stage[1];
  assign read_data  = read_stat_q ? stat_read_data : regs_read_data_q;
  assign read_error = read_stat_q ? stat_read_error : regs_read_error_q;

  // address bits 1:0 and the protection bits are ignored, and the bound checker reads the
  // queue and interrupt state
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-variable
  logic unused;
  // slang lint_on unused-but-set-variable
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused = (^s_csr_awaddr[1:0]) ^ (^s_csr_araddr[1:0]) ^ (^s_csr_awprot)
      ^ (^s_csr_arprot) ^ (^status_q.free_handles) ^ (^status_q.frag_used) ^ event_pop_taken
      ^ (^event_accepted) ^ (^int_status) ^ (^int_mask);

endmodule
