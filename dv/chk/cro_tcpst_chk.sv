module cro_tcpst_chk
  import cro_pkg::*;
#(
    parameter int LATENCY = 5
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input tcpst_in_t  in_data,
    input logic       out_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checks read part of the verdict and of the delayed request
    input tcpst_out_t out_data
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  localparam logic [WSCALE_W-1:0] WSCALE_TOP = WSCALE_W'(WSCALE_MAX);

  logic       [LATENCY-1:0] sent;
  tcpst_in_t                in_pipe        [LATENCY];
  tcpst_in_t                in_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     packet;
  logic                     kept_record;
  tcp_state_e               send_old_state;
  seq_t                     send_old_next;
  seq_t                     send_new_next;
  seq_t                     recv_old_next;
  seq_t                     recv_new_next;
  /* verilator lint_off UNUSEDSIGNAL */
  dir_state_t               send_old;
  dir_state_t               send_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     lane_less_fin;
  logic                     syn_without_scale;

  // request delayed by the pipeline depth
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= {sent[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    in_pipe[0] <= in_data;
    for (int i = 1; i < LATENCY; i++) begin
      in_pipe[i] <= in_pipe[i-1];
    end
  end

  assign in_seen = in_pipe[LATENCY-1];
  assign packet = out_data.req.source inside {SOURCE_PORT0, SOURCE_PORT1, SOURCE_FRAG};

  // a found record kept for the same connection
  assign kept_record = packet && in_seen.lookup == LOOKUP_FOUND && !out_data.recreate &&
      !out_data.delete_flow;
  always_comb begin
    if (out_data.dir) begin
      send_old       = in_seen.record.fields.dir1;
      send_new       = out_data.record.fields.dir1;
      send_old_state = in_seen.record.fields.dir1.state;
      send_old_next  = in_seen.record.fields.dir1.next_seq;
      send_new_next  = out_data.record.fields.dir1.next_seq;
      recv_old_next  = in_seen.record.fields.dir0.next_seq;
      recv_new_next  = out_data.record.fields.dir0.next_seq;
    end else begin
      send_old       = in_seen.record.fields.dir0;
      send_new       = out_data.record.fields.dir0;
      send_old_state = in_seen.record.fields.dir0.state;
      send_old_next  = in_seen.record.fields.dir0.next_seq;
      send_new_next  = out_data.record.fields.dir0.next_seq;
      recv_old_next  = in_seen.record.fields.dir1.next_seq;
      recv_new_next  = out_data.record.fields.dir1.next_seq;
    end
  end

  // an in-order fin that closed a direction without a lane, so without a burst
  assign lane_less_fin = kept_record && out_data.action == ACTION_NONE &&
      out_data.pkt_class == CLASS_IN_ORDER && out_data.reason == REASON_NONE && !out_data.abort &&
      !send_new.lane_valid && send_old_state != TCP_NONE;

  // fixed latency, one result per request
  a_valid_in_reset :
  assert property (@(posedge clk) history[1] && !rst_n && $past(!rst_n) |-> !out_valid);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == sent[LATENCY-1]);
  a_request_passes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data.req == in_seen.req);

  // write-back exactly when the record changed
  a_write_back_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && packet |-> out_data.write_back == (out_data.record != in_seen.record));
  a_unchanged_without_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_data.write_back |-> out_data.record == in_seen.record);
  a_no_write_back_without_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && packet && in_seen.lookup inside {LOOKUP_ABSENT, LOOKUP_REFUSED}
      |-> !out_data.write_back && !out_data.delete_flow);
  a_recreate_deletes :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.recreate |-> out_data.delete_flow);

  // a written scale is at most 14, or unknown on a picked-up flow or from the sender's syn
  // without the option
  assign syn_without_scale = packet && out_data.req.desc.flags.syn &&
      !out_data.req.desc.wscale_present;

  a_wscale_dir0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.record.fields.dir0.wscale != in_seen.record.fields.dir0.wscale
      |-> out_data.record.fields.dir0.wscale <= WSCALE_TOP ||
          out_data.record.fields.picked_up || (syn_without_scale && !out_data.dir));
  a_wscale_dir1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.record.fields.dir1.wscale != in_seen.record.fields.dir1.wscale
      |-> out_data.record.fields.dir1.wscale <= WSCALE_TOP ||
          out_data.record.fields.picked_up || (syn_without_scale && out_data.dir));

  // next_seq moves only by the bytes cut, plus an in-order fin
  a_cut_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.action == ACTION_CUT
      |-> send_new_next == out_data.seq + SEQ_W'(out_data.length) +
          SEQ_W'(out_data.end_of_stream));
  a_cut_from_next_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && kept_record && out_data.action == ACTION_CUT && send_old_state != TCP_NONE
      |-> out_data.seq == send_old_next);
  a_next_seq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && kept_record && out_data.action != ACTION_CUT && send_old_state != TCP_NONE &&
      !lane_less_fin |-> send_new_next == send_old_next);
  a_peer_next_seq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && kept_record |-> recv_new_next == recv_old_next);
  a_ctl_keeps_directions :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !packet
      |-> out_data.record.fields.dir0 == in_seen.record.fields.dir0 &&
          out_data.record.fields.dir1 == in_seen.record.fields.dir1);

  // verdict consistency
  a_cut_no_seg_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.action == ACTION_CUT
      |-> out_data.seg_op == SEG_NONE || (out_data.seg_op == SEG_DELETE && out_data.recreate));
  a_store_seg_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.action == ACTION_STORE
      |-> out_data.seg_op == (out_data.req.source == SOURCE_FRAG ? SEG_DATAGRAM : SEG_DATA));
  a_datagram_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.req.source == SOURCE_FRAG |-> out_data.action != ACTION_CUT);
  a_kept_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.action != ACTION_NONE
      |-> out_data.trim + out_data.length == out_data.req.desc.payload_len);
  a_nothing_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.action == ACTION_NONE |-> out_data.trim == '0 && out_data.length == '0);
  a_rejected_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.reason != REASON_NONE |-> out_data.action == ACTION_NONE);
  a_end_of_stream_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.end_of_stream |-> out_data.action == ACTION_CUT);

  // lanes: payload binds one, a bound lane never moves, and only a bound lane gets data
  a_payload_binds_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && kept_record && out_data.reason inside {REASON_NONE, REASON_OLD_DATA,
      REASON_OUT_OF_WINDOW, REASON_PAWS} && !out_data.req.desc.flags.rst &&
      out_data.req.desc.payload_len != '0 |-> send_new.lane_valid);
  a_lane_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && kept_record && send_old.lane_valid
      |-> send_new.lane_valid && send_new.lane == send_old.lane);
  a_action_has_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && packet && out_data.action == ACTION_CUT
      |-> send_new.lane_valid && out_data.lane == send_new.lane);
  a_lane_less_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && lane_less_fin
      |-> out_data.req.desc.flags.fin && out_data.req.desc.payload_len == '0 &&
          send_new.state == TCP_CLOSED && send_new_next == send_old_next + SEQ_W'(1));
  a_abort_on_valid_rst :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.abort
      |-> out_data.reason == REASON_NONE && out_data.event_valid &&
          out_data.event_data.kind == EVENT_RST_VALID &&
          out_data.record.fields.reset_seen);

endmodule

bind cro_tcpst cro_tcpst_chk #(
    .LATENCY(LATENCY)
) u_cro_tcpst_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (port.in_valid),
    .in_data  (port.in_data),
    .out_valid(port.out_valid),
    .out_data (port.out_data)
);
