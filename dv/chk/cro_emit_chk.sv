module cro_emit_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       cut_valid,
    input logic                                       cut_ready,
    input keep_t                                      cut_keep,
    input logic                                       cut_last,
    input pay_meta_t                                  cut_meta,
    input logic                                       notice_valid,
    input logic                                       notice_in_ready,
    input logic                                       notice_pop,
    input logic                                       notice_head_valid,
    input logic                                       scan_tvalid,
    input logic                                       scan_tready,
    input data_t                                      scan_tdata,
    input keep_t                                      scan_tkeep,
    input logic                                       scan_tlast,
    input scan_user_t                                 scan_tuser,
    input logic                                       ctx_tvalid,
    input logic                                       ctx_tready,
    input logic                                       return_pop,
    input logic                                       outstanding_valid,
    input logic                                       outstanding_in_ready,
    input logic                                       rsp_valid,
    input logic                                       rsp_mode,
    input logic                                       data_load,
    input logic                                       end_of_packet,
    input logic                                       stream_end,
    input logic                                       continue_source,
    input logic                                       continue_burst,
    input logic       [                         15:0] quantum_bytes,
    input count_t                                     beat_bytes,
    input logic                                       other_source_waiting,
    input logic       [$clog2(LANE_FIFO_BEATS+1)-1:0] fifo_count,
    input logic       [    $clog2(OUTSTANDING+1)-1:0] outstanding_count
);

  logic scan_beat;
  logic burst_open;
  logic first_beat;

  assign scan_beat  = scan_tvalid && scan_tready;
  assign first_beat = scan_beat && !burst_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
    end else if (scan_beat) begin
      burst_open <= !scan_tlast;
    end
  end

  // cut-through payload is packed from byte 0, so the lane queues keep as its length
  a_cut_packed :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid |-> cut_keep == packed_keep(
      cut_last, cut_meta.length
  ));

  // nothing accepted or offered in reset
  a_cut_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(cut_valid && cut_ready));
  a_cut_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cut_ready);
  a_ctx_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_tready);
  a_scan_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !scan_tvalid);

  // axi4-stream stability
  a_scan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_tvalid && !scan_tready |=> scan_tvalid && $stable(
      scan_tdata
  ) && $stable(
      scan_tkeep
  ) && $stable(
      scan_tlast
  ) && $stable(
      scan_tuser
  ));
  m_ctx_stable :
  assume property (@(posedge clk) disable iff (!rst_n) ctx_tvalid && !ctx_tready |=> ctx_tvalid);

  // fifo bounds
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= LANE_FIFO_BEATS);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_count) <= OUTSTANDING);
  a_notice_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) notice_valid |-> notice_in_ready);
  a_notice_before_payload :
  assert property (@(posedge clk) disable iff (!rst_n) notice_pop |-> notice_head_valid);
  a_outstanding_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_mode |-> outstanding_in_ready);

  // burst framing
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_tvalid |-> ((scan_tkeep & (scan_tkeep + keep_t'(1))) == '0));
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_beat && burst_open |-> scan_tuser.kind == BEAT_DATA);
  a_header_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_beat && (scan_tuser.kind != BEAT_DATA) |-> !scan_tlast);
  a_context_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_beat && (scan_tuser.kind == BEAT_CONTEXT) |-> scan_tkeep == '1);
  a_end_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_beat && (scan_tuser.end_of_stream || scan_tuser.abort) |-> scan_tlast);

  // burst length
  int unsigned burst_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_bytes <= 0;
    end else if (data_load) begin
      burst_bytes <= (end_of_packet && !continue_burst) ? 0 : burst_bytes + int'(beat_bytes);
    end
  end

  a_burst_runs_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_load && end_of_packet && !stream_end && continue_source && !other_source_waiting
      |-> continue_burst);
  a_burst_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_load && end_of_packet && other_source_waiting
      && (burst_bytes + int'(beat_bytes) >= int'(quantum_bytes)) |-> !continue_burst);
  a_burst_source_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_load && end_of_packet && continue_burst |-> continue_source && !stream_end);

  // one context return per context-mode burst, in burst order
  int unsigned context_bursts;
  int unsigned context_returns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_bursts  <= 0;
      context_returns <= 0;
    end else begin
      if (first_beat && (scan_tuser.kind == BEAT_CONTEXT)) begin
        context_bursts <= context_bursts + 1;
      end
      if (return_pop && outstanding_valid) begin
        context_returns <= context_returns + 1;
      end
    end
  end

  a_return_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_pop && outstanding_valid |-> context_returns < context_bursts);
  m_return_expected :
  assume property (@(posedge clk) disable iff (!rst_n) return_pop |-> outstanding_valid);

  // data of one direction leaves in offset order
  logic [FLOW_ID_W:0] scan_key;
  logic order_ok;
  seq_t next_offset[logic [FLOW_ID_W:0]];

  assign scan_key = {scan_tuser.flow_id, scan_tuser.dir};

  // the associative array takes only blocking writes
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      order_ok = 1'b1;
      next_offset.delete();
    end else begin
      order_ok = 1'b1;
      if (scan_beat && (scan_tuser.kind == BEAT_DATA)) begin
        if (next_offset.exists(
                scan_key
            ) && !scan_tuser.gap && (next_offset[scan_key] != scan_tuser.offset)) begin
          order_ok = 1'b0;
        end
        next_offset[scan_key] = scan_tuser.offset + seq_t'($countones(scan_tkeep));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_direction_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

endmodule

bind cro_emit_lane cro_emit_chk u_cro_emit_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cut_valid           (cut_valid),
    .cut_ready           (cut_ready),
    .cut_keep            (cut_keep),
    .cut_last            (cut_last),
    .cut_meta            (cut_meta),
    .notice_valid        (notice_valid),
    .notice_in_ready     (notice_in_ready),
    .notice_pop          (notice_pop),
    .notice_head_valid   (notice_head_valid),
    .scan_tvalid         (scan_tvalid),
    .scan_tready         (scan_tready),
    .scan_tdata          (scan_tdata),
    .scan_tkeep          (scan_tkeep),
    .scan_tlast          (scan_tlast),
    .scan_tuser          (scan_tuser),
    .ctx_tvalid          (ctx_tvalid),
    .ctx_tready          (ctx_tready),
    .return_pop          (return_pop),
    .outstanding_valid   (outstanding_valid),
    .outstanding_in_ready(outstanding_in_ready),
    .rsp_valid           (rsp_valid),
    .rsp_mode            (rsp_mode),
    .data_load           (data_load),
    .end_of_packet       (end_of_packet),
    .stream_end          (stream_end),
    .continue_source     (continue_source),
    .continue_burst      (continue_burst),
    .quantum_bytes       (quantum_bytes),
    .beat_bytes          (beat_bytes),
    .other_source_waiting(contested),
    .fifo_count          (fifo_count),
    .outstanding_count   (outstanding_count)
);
