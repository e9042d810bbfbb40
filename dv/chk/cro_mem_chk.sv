module cro_mem_chk
  import cro_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic       [MEM_CLIENTS-1:0]               rd_req_valid,
    input logic       [MEM_CLIENTS-1:0]               rd_req_ready,
    input mem_beats_t [MEM_CLIENTS-1:0]               rd_req_beats,
    input mem_tag_t   [MEM_CLIENTS-1:0]               rd_req_tag,
    input logic       [MEM_CLIENTS-1:0]               rd_rsp_valid,
    input mem_tag_t   [MEM_CLIENTS-1:0]               rd_rsp_tag,
    input logic       [MEM_CLIENTS-1:0]               rd_rsp_last,
    input logic       [MEM_CLIENTS-1:0]               wr_req_valid,
    input logic       [MEM_CLIENTS-1:0]               wr_req_ready,
    input logic       [MEM_CLIENTS-1:0]               wr_req_ack,
    input mem_tag_t   [MEM_CLIENTS-1:0]               wr_req_tag,
    input logic       [MEM_CLIENTS-1:0]               wr_rsp_valid,
    input mem_tag_t   [MEM_CLIENTS-1:0]               wr_rsp_tag,
    input logic       [      PORTS-1:0][MEM_ID_W-1:0] axi_awid,
    input mem_addr_t  [      PORTS-1:0]               axi_awaddr,
    input logic       [      PORTS-1:0][         7:0] axi_awlen,
    input logic       [      PORTS-1:0][         2:0] axi_awsize,
    input logic       [      PORTS-1:0][         1:0] axi_awburst,
    input logic       [      PORTS-1:0]               axi_awvalid,
    input logic       [      PORTS-1:0]               axi_awready,
    input data_t      [      PORTS-1:0]               axi_wdata,
    input keep_t      [      PORTS-1:0]               axi_wstrb,
    input logic       [      PORTS-1:0]               axi_wlast,
    input logic       [      PORTS-1:0]               axi_wvalid,
    input logic       [      PORTS-1:0]               axi_wready,
    input logic       [      PORTS-1:0][MEM_ID_W-1:0] axi_bid,
    input logic       [      PORTS-1:0][         1:0] axi_bresp,
    input logic       [      PORTS-1:0]               axi_bvalid,
    input logic       [      PORTS-1:0]               axi_bready,
    input logic       [      PORTS-1:0][MEM_ID_W-1:0] axi_arid,
    input mem_addr_t  [      PORTS-1:0]               axi_araddr,
    input logic       [      PORTS-1:0][         7:0] axi_arlen,
    input logic       [      PORTS-1:0][         2:0] axi_arsize,
    input logic       [      PORTS-1:0][         1:0] axi_arburst,
    input logic       [      PORTS-1:0]               axi_arvalid,
    input logic       [      PORTS-1:0]               axi_arready,
    input logic       [      PORTS-1:0][MEM_ID_W-1:0] axi_rid,
    input logic       [      PORTS-1:0][         1:0] axi_rresp,
    input logic       [      PORTS-1:0]               axi_rlast,
    input logic       [      PORTS-1:0]               axi_rvalid,
    input logic       [      PORTS-1:0]               axi_rready,
    input logic       [      PORTS-1:0]               w_push,
    input logic       [      PORTS-1:0]               w_push_last,
    input logic       [      PORTS-1:0][         1:0] stat_error,
    input logic       [      PORTS-1:0][         7:0] writes_in_flight
);

  localparam int IDS = 1 << MEM_ID_W;
  localparam int WRITES_IN_FLIGHT = 128;
  localparam int TAGS = 1 << MEM_TAG_W;
  localparam int BLOCK_W = MEM_ADDR_W - $clog2(BLOCK_BYTES);
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_BYTES_W);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int WID_W = MEM_ID_W - 1;

  function automatic logic [MEM_ID_W-1:0] write_id(mem_addr_t addr);
    logic [BLOCK_W-1:0] block;
    logic [  WID_W-1:0] fold;
    block = addr[MEM_ADDR_W-1-:BLOCK_W];
    fold  = '0;
    for (int i = 1; i < BLOCK_W; i += WID_W) begin
      fold = fold ^ WID_W'(block >> i);
    end
    return {1'b1, fold};
  endfunction

  function automatic logic burst_ok(logic [7:0] offset, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    return (size == SIZE_BEAT) && (burst == BURST_INCR) && (len < BLOCK_BEATS[7:0])
        && (offset[BEAT_BYTES_W-1:0] == '0)
        && ({1'b0, offset[BEAT_BYTES_W+:2]} + len[2:0] < BLOCK_BEATS[2:0]);
  endfunction

  // reset history, trusted only once two edges have been simulated
  logic [1:0] history = 2'b00;
  logic       reset_prev;
  logic       reset_held;

  always_ff @(posedge clk) begin
    history    <= {history[0], 1'b1};
    reset_prev <= !rst_n;
  end

  assign reset_held = history[1] && reset_prev;

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    logic ar_fire;
    logic r_fire;
    logic aw_fire;
    logic w_fire;
    logic b_fire;

    assign ar_fire = axi_arvalid[p] && axi_arready[p];
    assign r_fire  = axi_rvalid[p] && axi_rready[p];
    assign aw_fire = axi_awvalid[p] && axi_awready[p];
    assign w_fire  = axi_wvalid[p] && axi_wready[p];
    assign b_fire  = axi_bvalid[p] && axi_bready[p];

    // nothing moves in reset
    a_quiet_in_reset :
    assert property (@(posedge clk) !rst_n && reset_held |->
        !axi_arvalid[p] && !axi_awvalid[p] && !axi_wvalid[p] && !axi_rready[p] && !axi_bready[p]);

    // valid held and payload stable until ready
    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_arvalid[p] && !axi_arready[p] |=> axi_arvalid[p]
        && $stable(
        {axi_arid[p], axi_araddr[p], axi_arlen[p], axi_arsize[p], axi_arburst[p]}
    ));
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_awvalid[p] && !axi_awready[p] |=> axi_awvalid[p]
        && $stable(
        {axi_awid[p], axi_awaddr[p], axi_awlen[p], axi_awsize[p], axi_awburst[p]}
    ));
    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_wvalid[p] && !axi_wready[p] |=> axi_wvalid[p]
        && $stable(
        {axi_wdata[p], axi_wstrb[p], axi_wlast[p]}
    ));

    // bursts of 64-byte beats inside one block, on the block's own port
    a_ar_burst :
    assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid[p] |-> burst_ok(
        axi_araddr[p][7:0], axi_arlen[p], axi_arsize[p], axi_arburst[p]
    ) && ((^axi_araddr[p][MEM_ADDR_W-1-:BLOCK_W]) == p[0]));
    a_aw_burst :
    assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid[p] |-> burst_ok(
        axi_awaddr[p][7:0], axi_awlen[p], axi_awsize[p], axi_awburst[p]
    ) && ((^axi_awaddr[p][MEM_ADDR_W-1-:BLOCK_W]) == p[0]));

    // read ids below 128, write ids above
    a_ar_id_range :
    assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid[p] |-> !axi_arid[p][MEM_ID_W-1]);
    a_aw_id_range :
    assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid[p] |-> axi_awid[p][MEM_ID_W-1]);

    // read ids in flight
    logic [IDS-1:0] read_open;
    int reads_open;
    logic r_mid;
    logic [MEM_ID_W-1:0] r_mid_id;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_open  <= '0;
        reads_open <= 0;
        r_mid      <= 1'b0;
      end else begin
        if (ar_fire) begin
          read_open[axi_arid[p]] <= 1'b1;
        end
        if (r_fire && axi_rlast[p]) begin
          read_open[axi_rid[p]] <= 1'b0;
        end
        reads_open <= reads_open + int'(ar_fire) - int'(r_fire && axi_rlast[p]);
        if (r_fire) begin
          r_mid    <= !axi_rlast[p];
          r_mid_id <= axi_rid[p];
        end
      end
    end

    a_ar_id_free :
    assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_open[axi_arid[p]]);
    a_reads_limit :
    assert property (@(posedge clk) disable iff (!rst_n) reads_open <= READS_IN_FLIGHT);
    a_r_id_known :
    assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> read_open[axi_rid[p]]);

    // the dram must not interleave beats of different read bursts
    a_r_not_interleaved :
    assert property (@(posedge clk) disable iff (!rst_n) r_fire && r_mid |-> axi_rid[p] == r_mid_id);

    // write bursts: data after its address, last flag on the last beat
    logic [7:0] aw_len_queue[$];
    int w_beat;
    int bursts_buffered;
    int writes_open[IDS];
    logic w_without_aw;
    logic w_last_wrong;
    logic b_unknown;
    logic b_same;
    int aw_waiting;

    always_comb begin
      aw_waiting = aw_len_queue.size();
      b_same = aw_fire && b_fire && (axi_awid[p] == axi_bid[p]);
      w_without_aw = w_fire && (aw_len_queue.size() == 0);
      w_last_wrong = w_fire && (aw_len_queue.size() != 0)
          && (axi_wlast[p] != (w_beat == int'(aw_len_queue[0])));
      b_unknown = b_fire && (writes_open[axi_bid[p]] == 0);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_len_queue.delete();
        w_beat          <= 0;
        bursts_buffered <= 0;
        for (int i = 0; i < IDS; i++) begin
          writes_open[i] <= 0;
        end
      end else begin
        if (w_fire && axi_wlast[p] && (aw_len_queue.size() != 0)) begin
          void'(aw_len_queue.pop_front());
        end
        if (aw_fire) begin
          aw_len_queue.push_back(axi_awlen[p]);
        end
        if (w_fire) begin
          w_beat <= axi_wlast[p] ? 0 : w_beat + 1;
        end
        bursts_buffered <= bursts_buffered + int'(w_push[p] && w_push_last[p])
            - int'(w_fire && axi_wlast[p]);
        if (aw_fire && !b_same) begin
          writes_open[axi_awid[p]] <= writes_open[axi_awid[p]] + 1;
        end
        if (b_fire && !b_same) begin
          writes_open[axi_bid[p]] <= writes_open[axi_bid[p]] - 1;
        end
      end
    end

    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) !w_without_aw);
    a_wlast :
    assert property (@(posedge clk) disable iff (!rst_n) !w_last_wrong);
    a_b_id_known :
    assert property (@(posedge clk) disable iff (!rst_n) !b_unknown);

    // no ar while a write of its id waits for its b, which covers every write to its block
    a_ar_after_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_arvalid[p] |-> writes_open[write_id(axi_araddr[p])] == 0);

    // an address goes out only when its whole burst is buffered
    a_aw_whole_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_awvalid[p] |-> bursts_buffered > aw_waiting);

    // status outputs one cycle after their handshakes
    logic [1:0] errors_seen;
    int writes_unanswered;

    always_ff @(posedge clk) begin
      errors_seen <= 2'(r_fire && ((axi_rresp[p] != 2'b00) || axi_rid[p][MEM_ID_W-1]))
          + 2'(b_fire && ((axi_bresp[p] != 2'b00) || !axi_bid[p][MEM_ID_W-1]));
      if (!rst_n) begin
        writes_unanswered <= 0;
      end else begin
        writes_unanswered <= writes_unanswered + int'(aw_fire) - int'(b_fire);
      end
    end

    a_error_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_held || (stat_error[p] == errors_seen));
    a_writes_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(writes_in_flight[p]) >= writes_unanswered)
        && (int'(writes_in_flight[p]) <= WRITES_IN_FLIGHT));

  end

  for (genvar c = 0; c < MEM_CLIENTS; c++) begin : g_client

    logic rd_fire;
    logic wr_fire;

    assign rd_fire = rd_req_valid[c] && rd_req_ready[c];
    assign wr_fire = wr_req_valid[c] && wr_req_ready[c];

    a_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !rd_req_ready[c] && !wr_req_ready[c]);
    a_rsp_in_reset :
    assert property (@(posedge clk) !rst_n && reset_held |-> !rd_rsp_valid[c] && !wr_rsp_valid[c]);

    // responses only for issued requests, one burst at a time
    int reads_issued[TAGS];
    int acks_issued[TAGS];
    int beats_owed;
    logic rsp_mid;
    mem_tag_t rsp_mid_tag;
    int rsp_beat;
    logic rsp_unknown;
    logic ack_unknown;
    logic rd_same;
    logic ack_same;

    always_comb begin
      rd_same = rd_fire && rd_rsp_valid[c] && rd_rsp_last[c] && (rd_req_tag[c] == rd_rsp_tag[c]);
      ack_same = wr_fire && wr_req_ack[c] && wr_rsp_valid[c] && (wr_req_tag[c] == wr_rsp_tag[c]);
      rsp_unknown = rd_rsp_valid[c] && (reads_issued[rd_rsp_tag[c]] == 0);
      ack_unknown = wr_rsp_valid[c] && (acks_issued[wr_rsp_tag[c]] == 0);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < TAGS; i++) begin
          reads_issued[i] <= 0;
          acks_issued[i]  <= 0;
        end
        beats_owed <= 0;
        rsp_mid    <= 1'b0;
        rsp_beat   <= 0;
      end else begin
        if (rd_fire && !rd_same) begin
          reads_issued[rd_req_tag[c]] <= reads_issued[rd_req_tag[c]] + 1;
        end
        if (rd_rsp_valid[c] && rd_rsp_last[c] && !rd_same) begin
          reads_issued[rd_rsp_tag[c]] <= reads_issued[rd_rsp_tag[c]] - 1;
        end
        beats_owed <= beats_owed + (rd_fire ? int'(rd_req_beats[c]) + 1 : 0)
            - int'(rd_rsp_valid[c]);
        if (rd_rsp_valid[c]) begin
          rsp_mid     <= !rd_rsp_last[c];
          rsp_mid_tag <= rd_rsp_tag[c];
          rsp_beat    <= rd_rsp_last[c] ? 0 : rsp_beat + 1;
        end

        if (wr_fire && wr_req_ack[c] && !ack_same) begin
          acks_issued[wr_req_tag[c]] <= acks_issued[wr_req_tag[c]] + 1;
        end
        if (wr_rsp_valid[c] && !ack_same) begin
          acks_issued[wr_rsp_tag[c]] <= acks_issued[wr_rsp_tag[c]] - 1;
        end
      end
    end

    a_rsp_issued :
    assert property (@(posedge clk) disable iff (!rst_n) !rsp_unknown);
    a_rsp_beats_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[c] |-> beats_owed > 0);
    a_rsp_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_rsp_valid[c] && rsp_mid |-> rd_rsp_tag[c] == rsp_mid_tag);
    a_rsp_burst_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_rsp_valid[c] && (rsp_beat == BLOCK_BEATS - 1) |-> rd_rsp_last[c]);
    a_ack_issued :
    assert property (@(posedge clk) disable iff (!rst_n) !ack_unknown);

  end

endmodule

bind cro_mem cro_mem_chk u_cro_mem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (rd_req_ready),
    .rd_req_beats    (rd_req_beats),
    .rd_req_tag      (rd_req_tag),
    .rd_rsp_valid    (rd_rsp_valid),
    .rd_rsp_tag      (rd_rsp_tag),
    .rd_rsp_last     (rd_rsp_last),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (wr_req_ready),
    .wr_req_ack      (wr_req_ack),
    .wr_req_tag      (wr_req_tag),
    .wr_rsp_valid    (wr_rsp_valid),
    .wr_rsp_tag      (wr_rsp_tag),
    .axi_awid        (axi_awid),
    .axi_awaddr      (axi_awaddr),
    .axi_awlen       (axi_awlen),
    .axi_awsize      (axi_awsize),
    .axi_awburst     (axi_awburst),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_wdata       (axi_wdata),
    .axi_wstrb       (axi_wstrb),
    .axi_wlast       (axi_wlast),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_arid        (axi_arid),
    .axi_araddr      (axi_araddr),
    .axi_arlen       (axi_arlen),
    .axi_arsize      (axi_arsize),
    .axi_arburst     (axi_arburst),
    .axi_arvalid     (axi_arvalid),
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (axi_rready),
    .w_push          (w_push),
    .w_push_last     (w_push_last),
    .stat_error      (stat_error),
    .writes_in_flight(writes_in_flight)
);

module cro_mem_wr_engine_chk #(
    parameter int WRITE_BEATS = 32,
    parameter int BEAT_W      = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              w_push,
    input logic              w_in_ready,
    input logic              aw_push,
    input logic              aw_in_ready,
    input logic [BEAT_W-1:0] aw_count
);

  logic aw_full;

  assign aw_full = aw_count == BEAT_W'(WRITE_BEATS);

  // the credit rule upstream keeps both fifos from filling
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((w_push && !w_in_ready) || (aw_push && (!aw_in_ready || aw_full))));

endmodule

bind cro_mem_wr_engine cro_mem_wr_engine_chk #(
    .WRITE_BEATS(WRITE_BEATS),
    .BEAT_W     (BEAT_W)
) u_cro_mem_wr_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .w_push     (w_push),
    .w_in_ready (w_in_ready),
    .aw_push    (aw_push),
    .aw_in_ready(aw_in_ready),
    .aw_count   (aw_count)
);
