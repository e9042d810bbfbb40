module cro_mem
  import cro_pkg::*;
#(
    parameter  int WRITE_BEATS      = 32,
    parameter  int ACK_ENTRIES      = 16,
    parameter  int AGE_LIMIT        = 64,
    parameter  int COALESCE_WAIT    = 2,
    localparam int WRITES_IN_FLIGHT = 128,
    localparam int READ_COUNT_W     = $clog2(READS_IN_FLIGHT + 1),
    localparam int WRITE_COUNT_W    = $clog2(WRITES_IN_FLIGHT + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
           cro_mem_rd_if.mem                                 rd               [MEM_CLIENTS],
           cro_mem_wr_if.mem                                 wr               [MEM_CLIENTS],
           cro_axi_if.manager                                axi              [      PORTS],
    output logic              [PORTS-1:0]                    stat_read_issued,
    output logic              [PORTS-1:0]                    stat_write_issued,
    output logic              [PORTS-1:0]                    stat_read_stall,
    output logic              [PORTS-1:0]                    stat_write_stall,
    output logic              [PORTS-1:0][              1:0] stat_error,
    output logic              [PORTS-1:0][ READ_COUNT_W-1:0] reads_in_flight,
    output logic              [PORTS-1:0][WRITE_COUNT_W-1:0] writes_in_flight
);

  localparam int CLIENT_W = $clog2(MEM_CLIENTS);
  localparam int WID_W = MEM_ID_W - 1;
  localparam int WIDS = 1 << WID_W;
  localparam int BLOCK_W = MEM_ADDR_W - $clog2(BLOCK_BYTES);
  localparam int BEAT_W = $clog2(WRITE_BEATS + 1);
  localparam int ACK_COUNT_W = $clog2(ACK_ENTRIES + 1);
  localparam int RD_HEAD_W = WID_W + 1 + MEM_ADDR_W + MEM_BEATS_W + MEM_TAG_W;

  // port and write id of a block
  function automatic logic block_port(logic [BLOCK_W-1:0] block);
    return ^block;
  endfunction

  // bit 0 of the block is left out, so the ids of one port's blocks cover all values
  function automatic logic [WID_W-1:0] block_wid(logic [BLOCK_W-1:0] block);
    logic [WID_W-1:0] fold;
    fold = '0;
    for (int i = 1; i < BLOCK_W; i += WID_W) begin
      fold = fold ^ WID_W'(block >> i);
    end
    return fold;
  endfunction

  // client channels, flattened
  logic [MEM_CLIENTS-1:0] rd_req_valid;
  logic [MEM_CLIENTS-1:0] rd_req_ready;
  mem_addr_t [MEM_CLIENTS-1:0] rd_req_addr;
  mem_beats_t [MEM_CLIENTS-1:0] rd_req_beats;
  mem_tag_t [MEM_CLIENTS-1:0] rd_req_tag;
  logic [MEM_CLIENTS-1:0] rd_rsp_valid;
  data_t [MEM_CLIENTS-1:0] rd_rsp_data;
  mem_tag_t [MEM_CLIENTS-1:0] rd_rsp_tag;
  logic [MEM_CLIENTS-1:0] rd_rsp_last;

  logic [MEM_CLIENTS-1:0] wr_req_valid;
  logic [MEM_CLIENTS-1:0] wr_req_ready;
  mem_addr_t [MEM_CLIENTS-1:0] wr_req_addr;
  data_t [MEM_CLIENTS-1:0] wr_req_data;
  keep_t [MEM_CLIENTS-1:0] wr_req_strb;
  logic [MEM_CLIENTS-1:0] wr_req_ack;
  mem_tag_t [MEM_CLIENTS-1:0] wr_req_tag;
  logic [MEM_CLIENTS-1:0] wr_rsp_valid;
  mem_tag_t [MEM_CLIENTS-1:0] wr_rsp_tag;

  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_client_if
    assign rd_req_valid[c] = rd[c].req_valid;
    assign rd_req_addr[c]  = rd[c].req_addr;
    assign rd_req_beats[c] = rd[c].req_beats;
    assign rd_req_tag[c]   = rd[c].req_tag;
    assign rd[c].req_ready = rd_req_ready[c];
    assign rd[c].rsp_valid = rd_rsp_valid[c];
    assign rd[c].rsp_data  = rd_rsp_data[c];
    assign rd[c].rsp_tag   = rd_rsp_tag[c];
    assign rd[c].rsp_last  = rd_rsp_last[c];

    assign wr_req_valid[c] = wr[c].req_valid;
    assign wr_req_addr[c]  = wr[c].req_addr;
    assign wr_req_data[c]  = wr[c].req_data;
    assign wr_req_strb[c]  = wr[c].req_strb;
    assign wr_req_ack[c]   = wr[c].req_ack;
    assign wr_req_tag[c]   = wr[c].req_tag;
    assign wr[c].req_ready = wr_req_ready[c];
    assign wr[c].rsp_valid = wr_rsp_valid[c];
    assign wr[c].rsp_tag   = wr_rsp_tag[c];
  end

  // axi ports, flattened
  logic [PORTS-1:0][MEM_ID_W-1:0] axi_awid;
  mem_addr_t [PORTS-1:0] axi_awaddr;
  logic [PORTS-1:0][7:0] axi_awlen;
  logic [PORTS-1:0][2:0] axi_awsize;
  logic [PORTS-1:0][1:0] axi_awburst;
  logic [PORTS-1:0] axi_awvalid;
  logic [PORTS-1:0] axi_awready;
  data_t [PORTS-1:0] axi_wdata;
  keep_t [PORTS-1:0] axi_wstrb;
  logic [PORTS-1:0] axi_wlast;
  logic [PORTS-1:0] axi_wvalid;
  logic [PORTS-1:0] axi_wready;
  logic [PORTS-1:0][MEM_ID_W-1:0] axi_bid;
  logic [PORTS-1:0][1:0] axi_bresp;
  logic [PORTS-1:0] axi_bvalid;
  logic [PORTS-1:0] axi_bready;
  logic [PORTS-1:0][MEM_ID_W-1:0] axi_arid;
  mem_addr_t [PORTS-1:0] axi_araddr;
  logic [PORTS-1:0][7:0] axi_arlen;
  logic [PORTS-1:0][2:0] axi_arsize;
  logic [PORTS-1:0][1:0] axi_arburst;
  logic [PORTS-1:0] axi_arvalid;
  logic [PORTS-1:0] axi_arready;
  logic [PORTS-1:0][MEM_ID_W-1:0] axi_rid;
  data_t [PORTS-1:0] axi_rdata;
  logic [PORTS-1:0][1:0] axi_rresp;
  logic [PORTS-1:0] axi_rlast;
  logic [PORTS-1:0] axi_rvalid;
  logic [PORTS-1:0] axi_rready;

  for (genvar p = 0; p < PORTS; p++) begin : g_axi_if
    assign axi[p].awid    = axi_awid[p];
    assign axi[p].awaddr  = axi_awaddr[p];
    assign axi[p].awlen   = axi_awlen[p];
    assign axi[p].awsize  = axi_awsize[p];
    assign axi[p].awburst = axi_awburst[p];
    assign axi[p].awvalid = axi_awvalid[p];
    assign axi_awready[p] = axi[p].awready;
    assign axi[p].wdata   = axi_wdata[p];
    assign axi[p].wstrb   = axi_wstrb[p];
    assign axi[p].wlast   = axi_wlast[p];
    assign axi[p].wvalid  = axi_wvalid[p];
    assign axi_wready[p]  = axi[p].wready;
    assign axi_bid[p]     = axi[p].bid;
    assign axi_bresp[p]   = axi[p].bresp;
    assign axi_bvalid[p]  = axi[p].bvalid;
    assign axi[p].bready  = axi_bready[p];
    assign axi[p].arid    = axi_arid[p];
    assign axi[p].araddr  = axi_araddr[p];
    assign axi[p].arlen   = axi_arlen[p];
    assign axi[p].arsize  = axi_arsize[p];
    assign axi[p].arburst = axi_arburst[p];
    assign axi[p].arvalid = axi_arvalid[p];
    assign axi_arready[p] = axi[p].arready;
    assign axi_rid[p]     = axi[p].rid;
    assign axi_rdata[p]   = axi[p].rdata;
    assign axi_rresp[p]   = axi[p].rresp;
    assign axi_rlast[p]   = axi[p].rlast;
    assign axi_rvalid[p]  = axi[p].rvalid;
    assign axi[p].rready  = axi_rready[p];
  end

  // read requests wait in a skid per client, with port and write id worked out on entry
  logic [MEM_CLIENTS-1:0] rd_head_valid;
  logic [MEM_CLIENTS-1:0] rd_head_taken;
  logic [MEM_CLIENTS-1:0] rd_head_port;
  logic [MEM_CLIENTS-1:0][WID_W-1:0] rd_head_wid;
  mem_addr_t [MEM_CLIENTS-1:0] rd_head_addr;
  mem_beats_t [MEM_CLIENTS-1:0] rd_head_beats;
  mem_tag_t [MEM_CLIENTS-1:0] rd_head_tag;

  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_rd_skid
    cro_skid #(
        .WIDTH(RD_HEAD_W)
    ) u_skid (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(rd_req_valid[c]),
        .in_ready(rd_req_ready[c]),
        .in_data({
          block_wid(rd_req_addr[c][MEM_ADDR_W-1-:BLOCK_W]),
          block_port(rd_req_addr[c][MEM_ADDR_W-1-:BLOCK_W]),
          rd_req_addr[c],
          rd_req_beats[c],
          rd_req_tag[c]
        }),
        .out_valid(rd_head_valid[c]),
        .out_ready(rd_head_taken[c]),
        .out_data({
          rd_head_wid[c], rd_head_port[c], rd_head_addr[c], rd_head_beats[c], rd_head_tag[c]
        })
    );
  end

  // write requests are arbitrated straight off the client ports
  logic [MEM_CLIENTS-1:0] wr_port;
  logic [MEM_CLIENTS-1:0][WID_W-1:0] wr_wid;

  always_comb begin
    for (int c = 0; c < MEM_CLIENTS; c++) begin
      wr_port[c] = block_port(wr_req_addr[c][MEM_ADDR_W-1-:BLOCK_W]);
      wr_wid[c]  = block_wid(wr_req_addr[c][MEM_ADDR_W-1-:BLOCK_W]);
    end
  end

  // per-port state shared with the checker
  logic [PORTS-1:0][MEM_CLIENTS-1:0] rd_issue;
  logic [PORTS-1:0][MEM_CLIENTS-1:0] wr_accept;
  logic [PORTS-1:0][MEM_CLIENTS-1:0] rd_blocked;
  logic [PORTS-1:0] read_waiting;
  logic [PORTS-1:0][WIDS-1:0] pending;
  logic [PORTS-1:0][WIDS-1:0] wait_mask;
  logic [PORTS-1:0] w1_valid;
  logic [PORTS-1:0][WID_W-1:0] w1_wid;
  logic [PORTS-1:0] w_push;
  logic [PORTS-1:0] w_push_last;
  logic [PORTS-1:0] aw_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */

  logic [PORTS-1:0] beat_valid;
  logic [PORTS-1:0][CLIENT_W-1:0] beat_client;
  mem_tag_t [PORTS-1:0] beat_tag;
  data_t [PORTS-1:0] beat_data;
  logic [PORTS-1:0] beat_last;
  logic [PORTS-1:0] beat_taken;
  logic [PORTS-1:0] ack_valid;
  logic [PORTS-1:0][CLIENT_W-1:0] ack_client;
  mem_tag_t [PORTS-1:0] ack_tag;
  logic [PORTS-1:0] ack_taken;
  logic [PORTS-1:0] read_error;
  logic [PORTS-1:0] write_error;

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    // read arbitration
    logic [MEM_CLIENTS-1:0] rd_request;
    logic [MEM_CLIENTS-1:0] rd_grant;
    logic [CLIENT_W-1:0] rd_index;
    logic rd_issue_ready;
    logic [WID_W-1:0] rd_issue_wid;
    logic ar_out_waiting;
    logic [WID_W-1:0] ar_out_wid;
    logic ar_skid_waiting;
    logic [WID_W-1:0] ar_skid_wid;

    always_comb begin
      for (int c = 0; c < MEM_CLIENTS; c++) begin
        rd_blocked[p][c] = rd_head_valid[c] && (rd_head_port[c] == p[0])
            && (pending[p][rd_head_wid[c]] || (w1_valid[p] && (w1_wid[p] == rd_head_wid[c])));
        rd_request[c] = rd_head_valid[c] && (rd_head_port[c] == p[0]) && !rd_blocked[p][c];
      end
    end

    assign read_waiting[p] = rd_blocked[p] != '0;

    cro_mem_arb #(
        .N        (MEM_CLIENTS),
        .AGE_LIMIT(AGE_LIMIT)
    ) u_rd_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (rd_request),
        .advance    (rd_issue_ready),
        .grant      (rd_grant),
        .grant_index(rd_index)
    );

    assign rd_issue[p]  = rd_grant & {MEM_CLIENTS{rd_issue_ready}};
    assign rd_issue_wid = rd_head_wid[rd_index];

    cro_mem_rd_engine u_rd (
        .clk            (clk),
        .rst_n          (rst_n),
        .issue_valid    (rd_request != '0),
        .issue_ready    (rd_issue_ready),
        .issue_addr     (rd_head_addr[rd_index]),
        .issue_beats    (rd_head_beats[rd_index]),
        .issue_client   (rd_index),
        .issue_tag      (rd_head_tag[rd_index]),
        .issue_wid      (rd_issue_wid),
        .ar_out_waiting (ar_out_waiting),
        .ar_out_wid     (ar_out_wid),
        .ar_skid_waiting(ar_skid_waiting),
        .ar_skid_wid    (ar_skid_wid),
        .arid           (axi_arid[p]),
        .araddr         (axi_araddr[p]),
        .arlen          (axi_arlen[p]),
        .arsize         (axi_arsize[p]),
        .arburst        (axi_arburst[p]),
        .arvalid        (axi_arvalid[p]),
        .arready        (axi_arready[p]),
        .rid            (axi_rid[p]),
        .rdata          (axi_rdata[p]),
        .rresp          (axi_rresp[p]),
        .rlast          (axi_rlast[p]),
        .rvalid         (axi_rvalid[p]),
        .rready         (axi_rready[p]),
        .beat_valid     (beat_valid[p]),
        .beat_client    (beat_client[p]),
        .beat_tag       (beat_tag[p]),
        .beat_data      (beat_data[p]),
        .beat_last      (beat_last[p]),
        .beat_taken     (beat_taken[p]),
        .in_flight      (reads_in_flight[p]),
        .error          (read_error[p])
    );

    // writes to an id that a read is waiting on are held back, so the read cannot starve. a
    // granted read holds its id until its ar handshake, so that no later write sends its aw first
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_mask[p] <= '0;
      end else begin
        wait_mask[p] <= '0;
        for (int c = 0; c < MEM_CLIENTS; c++) begin
          if (rd_blocked[p][c]) begin
            wait_mask[p][rd_head_wid[c]] <= 1'b1;
          end
        end
        if (rd_issue[p] != '0) begin
          wait_mask[p][rd_issue_wid] <= 1'b1;
        end
        if (ar_out_waiting) begin
          wait_mask[p][ar_out_wid] <= 1'b1;
        end
        if (ar_skid_waiting) begin
          wait_mask[p][ar_skid_wid] <= 1'b1;
        end
      end
    end

    // write acceptance, counting the beat in the input stage against every buffer
    logic [MEM_CLIENTS-1:0] wr_request;
    logic [MEM_CLIENTS-1:0] wr_grant;
    logic [CLIENT_W-1:0] wr_index;
    logic [BEAT_W-1:0] w_count;
    logic open_valid;
    logic [WRITE_COUNT_W-1:0] bursts;
    logic [ACK_COUNT_W-1:0] ack_free;
    logic ack_space;
    logic wr_can_accept;

    logic w1_ack;
    logic w1_new_burst;
    logic [MEM_ADDR_W-1:BEAT_BYTES_W] w1_beat;
    data_t w1_data;
    keep_t w1_strb;
    logic [CLIENT_W-1:0] w1_client;
    mem_tag_t w1_tag;

    assign ack_space = ack_free > ACK_COUNT_W'(w1_valid[p] && w1_ack);
    assign wr_can_accept = rst_n
        && ((BEAT_W + 1)'(w_count) + (BEAT_W + 1)'(open_valid) + (BEAT_W + 1)'(w1_valid[p])
            < WRITE_BEATS[BEAT_W:0])
        && ((WRITE_COUNT_W + 1)'(bursts) + (WRITE_COUNT_W + 1)'(w1_valid[p])
            < WRITES_IN_FLIGHT[WRITE_COUNT_W:0]);

    // the mask shows a read only from the cycle after its grant, so the grant itself holds its id
    always_comb begin
      for (int c = 0; c < MEM_CLIENTS; c++) begin
        wr_request[c] = wr_req_valid[c] && (wr_port[c] == p[0]) && !wait_mask[p][wr_wid[c]]
            && !((rd_issue[p] != '0) && (wr_wid[c] == rd_issue_wid))
            && (!wr_req_ack[c] || ack_space);
      end
    end

    cro_mem_arb #(
        .N        (MEM_CLIENTS),
        .AGE_LIMIT(AGE_LIMIT)
    ) u_wr_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (wr_request),
        .advance    (wr_can_accept),
        .grant      (wr_grant),
        .grant_index(wr_index)
    );

    assign wr_accept[p] = wr_grant & {MEM_CLIENTS{wr_can_accept}};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w1_valid[p] <= 1'b0;
      end else begin
        w1_valid[p] <= wr_accept[p] != '0;
      end
    end

    always_ff @(posedge clk) begin
      w1_ack    <= wr_req_ack[wr_index];
      w1_beat   <= wr_req_addr[wr_index][MEM_ADDR_W-1:BEAT_BYTES_W];
      w1_data   <= wr_req_data[wr_index];
      w1_strb   <= wr_req_strb[wr_index];
      w1_wid[p] <= wr_wid[wr_index];
      w1_client <= wr_index;
      w1_tag    <= wr_req_tag[wr_index];
    end

    // coalescing and the pending-write table
    mem_addr_t aw_push_addr;
    mem_beats_t aw_push_beats;
    logic [WID_W-1:0] aw_push_wid;
    data_t w_push_data;
    keep_t w_push_strb;
    logic done;
    logic [WID_W-1:0] done_wid;

    cro_mem_coalesce #(
        .COALESCE_WAIT(COALESCE_WAIT)
    ) u_coalesce (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (w1_valid[p]),
        .in_beat      (w1_beat),
        .in_data      (w1_data),
        .in_strb      (w1_strb),
        .in_wid       (w1_wid[p]),
        .in_new_burst (w1_new_burst),
        .close_request(read_waiting[p]),
        .open_valid   (open_valid),
        .w_push       (w_push[p]),
        .w_push_data  (w_push_data),
        .w_push_strb  (w_push_strb),
        .w_push_last  (w_push_last[p]),
        .aw_push      (aw_push[p]),
        .aw_push_addr (aw_push_addr),
        .aw_push_beats(aw_push_beats),
        .aw_push_wid  (aw_push_wid)
    );

    cro_mem_pwt #(
        .ACK_ENTRIES     (ACK_ENTRIES),
        .WRITES_IN_FLIGHT(WRITES_IN_FLIGHT)
    ) u_pwt (
        .clk             (clk),
        .rst_n           (rst_n),
        .open            (w1_new_burst),
        .open_wid        (w1_wid[p]),
        .done            (done),
        .done_wid        (done_wid),
        .pending         (pending[p]),
        .in_flight       (bursts),
        .ack_alloc       (w1_valid[p] && w1_ack),
        .ack_new_burst   (w1_new_burst),
        .ack_wid         (w1_wid[p]),
        .ack_alloc_client(w1_client),
        .ack_alloc_tag   (w1_tag),
        .ack_free        (ack_free),
        .ack_valid       (ack_valid[p]),
        .ack_client      (ack_client[p]),
        .ack_tag         (ack_tag[p]),
        .ack_taken       (ack_taken[p])
    );

    cro_mem_wr_engine #(
        .WRITE_BEATS(WRITE_BEATS)
    ) u_wr (
        .clk          (clk),
        .rst_n        (rst_n),
        .w_push       (w_push[p]),
        .w_push_data  (w_push_data),
        .w_push_strb  (w_push_strb),
        .w_push_last  (w_push_last[p]),
        .aw_push      (aw_push[p]),
        .aw_push_addr (aw_push_addr),
        .aw_push_beats(aw_push_beats),
        .aw_push_wid  (aw_push_wid),
        .w_count      (w_count),
        .awid         (axi_awid[p]),
        .awaddr       (axi_awaddr[p]),
        .awlen        (axi_awlen[p]),
        .awsize       (axi_awsize[p]),
        .awburst      (axi_awburst[p]),
        .awvalid      (axi_awvalid[p]),
        .awready      (axi_awready[p]),
        .wdata        (axi_wdata[p]),
        .wstrb        (axi_wstrb[p]),
        .wlast        (axi_wlast[p]),
        .wvalid       (axi_wvalid[p]),
        .wready       (axi_wready[p]),
        .bid          (axi_bid[p]),
        .bresp        (axi_bresp[p]),
        .bvalid       (axi_bvalid[p]),
        .bready       (axi_bready[p]),
        .done         (done),
        .done_wid     (done_wid),
        .error        (write_error[p])
    );

    // statistics
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stat_read_issued[p]  <= 1'b0;
        stat_write_issued[p] <= 1'b0;
        stat_read_stall[p]   <= 1'b0;
        stat_write_stall[p]  <= 1'b0;
        stat_error[p]        <= '0;
      end else begin
        stat_read_issued[p]  <= axi_arvalid[p] && axi_arready[p];
        stat_write_issued[p] <= axi_awvalid[p] && axi_awready[p];
        stat_read_stall[p]   <= (read_waiting[p] || (rd_request != '0)) && (rd_issue[p] == '0);
        stat_write_stall[p]  <= (wr_request != '0) && !wr_can_accept;
        stat_error[p]        <= 2'(read_error[p]) + 2'(write_error[p]);
      end
    end

    // kept apart from the table count, which drops with done a cycle after the b handshake
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        writes_in_flight[p] <= '0;
      end else begin
        writes_in_flight[p] <= writes_in_flight[p] + WRITE_COUNT_W'(w1_new_burst)
            - WRITE_COUNT_W'(axi_bvalid[p] && axi_bready[p]);
      end
    end

  end

  always_comb begin
    rd_head_taken = '0;
    wr_req_ready  = '0;
    for (int p = 0; p < PORTS; p++) begin
      rd_head_taken = rd_head_taken | rd_issue[p];
      wr_req_ready  = wr_req_ready | wr_accept[p];
    end
  end

  // responses back to the clients
  cro_mem_rsp u_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat_client(beat_client),
      .beat_tag   (beat_tag),
      .beat_data  (beat_data),
      .beat_last  (beat_last),
      .beat_taken (beat_taken),
      .ack_valid  (ack_valid),
      .ack_client (ack_client),
      .ack_tag    (ack_tag),
      .ack_taken  (ack_taken),
      .rd_valid   (rd_rsp_valid),
      .rd_data    (rd_rsp_data),
      .rd_tag     (rd_rsp_tag),
      .rd_last    (rd_rsp_last),
      .wr_valid   (wr_rsp_valid),
      .wr_tag     (wr_rsp_tag)
  );

endmodule
