module cro_tcpst (
    input logic              clk,
    input logic              rst_n,
    input cro_pkg::cfg_t     cfg,
          cro_tcpst_if.tcpst port
);
  import cro_pkg::*;
  import cro_tcpst_pkg::*;

  localparam int LATENCY = 5;

  // connection decisions and class
  typedef struct packed {
    pipe_req_t    req;
    flow_record_t record;
    time_t        now;
    logic         packet;
    logic         found;
    logic         no_record;
    logic         delete_flow;
    logic         recreate;
    logic         stale_flush;
    logic         fresh;
    logic         d;
    logic         syn_only;
    logic         no_data;
    logic         capture;
    logic         negotiate;
    logic         peer_open;
    logic         pickup;
    logic         rst_valid;
    logic         window_update;
    logic         ts_update;
    logic         refresh;
    logic         classed;
    class_e       pkt_class;
    reason_e      reason;
    logic         event_valid;
    event_e       event_kind;
    seq_t         data_seq;
    seq_t         seq_before;
    seq_t         end_seq;
    frame_len_t   trim;
    frame_len_t   kept_partly;
  } stage3_t;

  // new record and verdict
  typedef struct packed {
    pipe_req_t    req;
    flow_record_t old_record;
    flow_record_t new_record;
    logic         packet;
    logic         found;
    logic         no_record;
    logic         delete_flow;
    logic         recreate;
    class_e       pkt_class;
    reason_e      reason;
    action_e      action;
    logic         dir;
    logic         lane;
    seq_t         seq;
    seq_t         isn;
    frame_len_t   trim;
    frame_len_t   length;
    logic         end_of_stream;
    logic         aborted;
    seg_op_e      seg_op;
    logic         event_valid;
    event_t       event_data;
    seg_dir_t     seg_dir0;
    seg_dir_t     seg_dir1;
    tcpst_prior_t prior;
  } stage4_t;

  // a direction whose stream carried payload and has not ended at a fin or rst is open
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seg_dir_t seg_dir(dir_state_t direction);
    seg_dir_t result;
    result.seg_ptr    = direction.seg_ptr;
    result.seg_valid  = direction.seg_valid;
    result.next_seq   = direction.next_seq;
    result.isn        = direction.isn;
    result.lane       = direction.lane;
    result.open       = direction.ctx_valid && direction.state != TCP_CLOSED &&
        direction.state != TCP_RESET;
    result.ctx_valid  = direction.ctx_valid;
    result.ctx_replay = direction.ctx_replay;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [LATENCY-1:0] valid_pipe;

  stage3_t                  s3_next;
  stage4_t                  s4_next;
  tcpst_out_t               out_next;

  stage2_t                  s2;
  stage3_t                  s3;
  stage4_t                  s4;
  tcpst_out_t               out_data;

  // stages 1 and 2: sequence and window arithmetic
  cro_tcpst_seq u_seq (
      .clk     (clk),
      .cfg     (cfg),
      .in_data (port.in_data),
      .out_data(s2)
  );

  // the stage blocks copy whole descriptors and directions into locals and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  // stage 3: lookup, expiry, handshake, pickup, rst, class
  always_comb begin
    desc_t        desc;
    flow_fields_t fields;
    dir_state_t   send;
    dir_state_t   recv;
    tcp_state_e   send_state;
    tcp_state_e   recv_state;
    logic         has_record;
    logic         picked;
    logic         syn_reject;
    logic         none_reject;
    logic         rst_seen;
    logic         rst_exact;
    logic         rst_in_window;
    logic         accepted;
    logic         paws_fail;

    desc                  = s2.req.desc;
    fields                = s2.record.fields;

    s3_next.req           = s2.req;
    s3_next.record        = s2.record;
    s3_next.now           = s2.now;
    s3_next.packet        = s2.packet;
    s3_next.syn_only      = s2.syn_only;
    s3_next.no_data       = s2.no_data;
    s3_next.data_seq      = s2.data_seq;
    s3_next.seq_before    = s2.seq_before;
    s3_next.end_seq       = s2.end_seq;
    s3_next.trim          = s2.trim;
    s3_next.kept_partly   = desc.payload_len - s2.trim;

    s3_next.found         = s2.lookup == LOOKUP_FOUND;
    s3_next.no_record     = 1'b0;
    s3_next.delete_flow   = 1'b0;
    s3_next.recreate      = 1'b0;
    s3_next.stale_flush   = 1'b0;
    s3_next.capture       = 1'b0;
    s3_next.negotiate     = 1'b0;
    s3_next.peer_open     = 1'b0;
    s3_next.pickup        = 1'b0;
    s3_next.rst_valid     = 1'b0;
    s3_next.window_update = 1'b0;
    s3_next.ts_update     = 1'b0;
    s3_next.refresh       = 1'b0;
    s3_next.classed       = 1'b0;
    s3_next.pkt_class     = CLASS_CONTROL;
    s3_next.reason        = REASON_NONE;
    s3_next.event_valid   = 1'b0;
    s3_next.event_kind    = EVENT_OUT_OF_WINDOW;
    syn_reject            = 1'b0;
    none_reject           = 1'b0;
    has_record            = 1'b0;
    paws_fail             = 1'b0;

    // lookup and expiry
    if (s2.packet) begin
      if (s2.lookup == LOOKUP_REFUSED) begin
        s3_next.no_record   = 1'b1;
        s3_next.reason      = REASON_TABLE_FULL;
        s3_next.event_valid = 1'b1;
        s3_next.event_kind  = EVENT_TABLE_FULL;
      end else if (s2.lookup == LOOKUP_ABSENT) begin
        s3_next.no_record = 1'b1;
        s3_next.reason    = REASON_NO_FLOW;
      end else if (s2.lookup == LOOKUP_CREATED) begin
        has_record = 1'b1;
      end else if (s2.expired) begin
        s3_next.delete_flow = 1'b1;
        if (s2.syn_only || s2.midstream) begin
          s3_next.recreate = 1'b1;
          has_record       = 1'b1;
        end else begin
          s3_next.no_record = 1'b1;
          s3_next.reason    = REASON_NO_FLOW;
        end
      end else if (s2.closed) begin
        if (s2.syn_only) begin
          s3_next.delete_flow = 1'b1;
          s3_next.recreate    = 1'b1;
          has_record          = 1'b1;
        end else begin
          s3_next.reason = REASON_FLOW_RESET;
        end
      end else begin
        has_record = 1'b1;
      end
    end else begin
      s3_next.delete_flow = s3_next.found && s2.req.source == SOURCE_AGE_PROBE && s2.expired;

      // a flush chosen for a deleted flow finds the newer flow of its key and leaves it alone
      s3_next.stale_flush = s2.req.source inside {SOURCE_AGE_FLUSH, SOURCE_SEG_FLUSH} &&
          fields.flow_id != s2.req.ctl.flow_id;

      // a pressure flush is reported once it finds buffered data to flush
      if (s3_next.found && !s3_next.stale_flush && s2.req.source == SOURCE_AGE_FLUSH &&
          dir_of(fields.dir0, fields.dir1, s2.req.ctl.dir).seg_valid) begin
        s3_next.event_valid = 1'b1;
        s3_next.event_kind  = EVENT_PRESSURE_FLUSH;
      end
    end

    // a created or recreated record starts with both directions empty
    s3_next.fresh = s2.packet && (s2.lookup == LOOKUP_CREATED || s3_next.recreate);
    s3_next.d     = s3_next.fresh ? 1'b0 : s2.d_rec;
    send          = dir_of(fields.dir0, fields.dir1, s2.d_rec);
    recv          = dir_of(fields.dir0, fields.dir1, !s2.d_rec);
    send_state    = s3_next.fresh ? TCP_NONE : send.state;
    recv_state    = s3_next.fresh ? TCP_NONE : recv.state;
    picked        = s3_next.fresh ? !s2.syn_only : fields.picked_up;

    // handshake and pickup
    if (has_record) begin
      // the options are settled by whichever syn finds the peer's syn, also in a simultaneous open
      if (s2.syn_only) begin
        if (send_state == TCP_NONE) begin
          s3_next.capture   = 1'b1;
          s3_next.negotiate = recv_state == TCP_SYN;
        end else if (!(send_state == TCP_SYN && s2.retransmit)) begin
          syn_reject = 1'b1;
        end
      end else if (s2.syn_ack) begin
        if (send_state == TCP_NONE && recv_state == TCP_SYN) begin
          s3_next.capture   = 1'b1;
          s3_next.negotiate = 1'b1;
          s3_next.peer_open = s2.peer_acked;
        end else if (!(send_state == TCP_SYN && s2.retransmit)) begin
          syn_reject = 1'b1;
        end
      end else begin
        if (send_state == TCP_NONE) begin
          s3_next.pickup = picked;
          none_reject    = !picked;
        end
        s3_next.peer_open = desc.flags.ack && recv_state == TCP_SYN && s2.peer_acked &&
            !none_reject;
      end
    end

    if (syn_reject) begin
      s3_next.pkt_class   = CLASS_OUTSIDE;
      s3_next.reason      = REASON_OUT_OF_WINDOW;
      s3_next.event_valid = 1'b1;
      s3_next.event_kind  = EVENT_OUT_OF_WINDOW;
    end else if (none_reject) begin
      s3_next.reason = REASON_NO_FLOW;
    end

    // rst, judged against the sequence point left by capture or pickup
    rst_seen      = has_record && !syn_reject && !none_reject && desc.flags.rst;
    rst_exact     = s3_next.pickup || (!s3_next.capture && s2.rst_exact);
    rst_in_window = !s3_next.pickup && !s3_next.capture && s2.rst_in_window;
    if (rst_seen) begin
      s3_next.event_valid = 1'b1;
      if (rst_exact) begin
        s3_next.rst_valid  = 1'b1;
        s3_next.event_kind = EVENT_RST_VALID;
      end else if (rst_in_window) begin
        s3_next.reason     = REASON_RST_INEXACT;
        s3_next.event_kind = EVENT_RST_INEXACT;
      end else begin
        s3_next.pkt_class  = CLASS_OUTSIDE;
        s3_next.reason     = REASON_OUT_OF_WINDOW;
        s3_next.event_kind = EVENT_OUT_OF_WINDOW;
      end
    end

    // sequence class and paws
    accepted = has_record && !syn_reject && !none_reject && !rst_seen;
    s3_next.classed = accepted;
    if (accepted) begin
      if (s2.no_data) begin
        s3_next.pkt_class = CLASS_CONTROL;
      end else if (send_state == TCP_CLOSED && s2.beyond_fin) begin
        s3_next.pkt_class = CLASS_OUTSIDE;
      end else if (s3_next.capture || s3_next.pickup || s2.rel_zero) begin
        s3_next.pkt_class = CLASS_IN_ORDER;
      end else if (s2.rel_behind) begin
        s3_next.pkt_class = s2.partly_new ? CLASS_PARTLY_OLD : CLASS_OLD;
      end else if (s2.fits_window) begin
        s3_next.pkt_class = CLASS_FUTURE;
      end else begin
        s3_next.pkt_class = CLASS_OUTSIDE;
      end

      // capture and pickup copy the timestamp, so only a known direction can fail
      paws_fail = !s3_next.fresh && !s3_next.capture && !s3_next.pickup &&
          send.ts_enabled && desc.ts_present && s2.ts_behind;
      if (paws_fail) begin
        s3_next.pkt_class = CLASS_DROPPED;
      end

      if (s3_next.pkt_class == CLASS_OLD) begin
        s3_next.reason = REASON_OLD_DATA;
      end else if (s3_next.pkt_class == CLASS_OUTSIDE) begin
        s3_next.reason      = REASON_OUT_OF_WINDOW;
        s3_next.event_valid = 1'b1;
        s3_next.event_kind  = EVENT_OUT_OF_WINDOW;
      end else if (s3_next.pkt_class == CLASS_DROPPED) begin
        s3_next.reason      = REASON_PAWS;
        s3_next.event_valid = 1'b1;
        s3_next.event_kind  = EVENT_PAWS;
      end else begin
        s3_next.refresh = 1'b1;
      end

      s3_next.ts_update = !s3_next.fresh && !s3_next.capture && !s3_next.pickup &&
          send.ts_enabled && desc.ts_present &&
          s3_next.pkt_class inside {CLASS_IN_ORDER, CLASS_PARTLY_OLD};
    end

    s3_next.window_update = desc.flags.ack && (accepted || s3_next.rst_valid);
    s3_next.refresh       = s3_next.refresh || s3_next.rst_valid;
  end

  // stage 4: record update, action and verdict
  always_comb begin
    desc_t        desc;
    flow_fields_t fields;
    dir_state_t   send;
    dir_state_t   recv;
    logic         old_segments;
    logic         old_open;
    logic         old_delete;
    logic         data_class;
    logic         cut;
    logic         quiet_fin;
    logic         datagram;

    desc                  = s3.req.desc;
    fields                = s3.record.fields;
    old_segments          = fields.dir0.seg_valid || fields.dir1.seg_valid;

    // both directions as they were, for a deletion or a valid rst
    s4_next.seg_dir0      = seg_dir(fields.dir0);
    s4_next.seg_dir1      = seg_dir(fields.dir1);
    old_open              = s4_next.seg_dir0.open || s4_next.seg_dir1.open;
    old_delete            = s3.delete_flow && (old_segments || old_open);

    s4_next.req           = s3.req;
    s4_next.old_record    = s3.record;
    s4_next.packet        = s3.packet;
    s4_next.found         = s3.found;
    s4_next.no_record     = s3.no_record;
    s4_next.delete_flow   = s3.delete_flow;
    s4_next.recreate      = s3.recreate;
    s4_next.pkt_class     = s3.pkt_class;
    s4_next.reason        = s3.reason;
    s4_next.aborted       = s3.rst_valid;
    s4_next.end_of_stream = 1'b0;
    s4_next.action        = ACTION_NONE;
    s4_next.seg_op        = SEG_NONE;
    s4_next.trim          = '0;
    s4_next.length        = '0;

    send                  = s3.fresh ? '0 : dir_of(fields.dir0, fields.dir1, s3.d);
    recv                  = s3.fresh ? '0 : dir_of(fields.dir0, fields.dir1, !s3.d);

    // sender as found, for a store that cro_seg refuses
    s4_next.prior.last_seen  = fields.last_seen;
    s4_next.prior.ts_recent  = send.ts_recent;
    s4_next.prior.lane       = send.lane;
    s4_next.prior.lane_valid = send.lane_valid;
    s4_next.prior.fin_seen   = send.fin_seen;

    if (s3.fresh) begin
      fields.reset_seen = 1'b0;
      fields.picked_up  = !s3.syn_only;
      fields.initiator  = desc.dir;
    end

    // handshake
    if (s3.capture) begin
      send.isn            = desc.seq;
      send.next_seq       = s3.data_seq;
      send.window         = desc.window;
      send.syn_window     = 1'b1;
      if (!desc.wscale_present) begin
        send.wscale = WSCALE_UNKNOWN;
      end else begin
        send.wscale = desc.wscale > WSCALE_TOP ? WSCALE_TOP : desc.wscale;
      end
      send.ts_enabled     = desc.ts_present;
      send.ts_recent      = desc.ts_value;
      send.state          = TCP_SYN;
    end
    if (s3.negotiate) begin
      if (!(desc.wscale_present && recv.wscale != WSCALE_UNKNOWN)) begin
        send.wscale = '0;
        recv.wscale = '0;
      end
      if (!(desc.ts_present && recv.ts_enabled)) begin
        send.ts_enabled = 1'b0;
        recv.ts_enabled = 1'b0;
      end
    end
    if (s3.peer_open) begin
      recv.state = TCP_OPEN;
    end

    // midstream pickup
    if (s3.pickup) begin
      send.next_seq   = desc.seq;
      send.isn        = s3.seq_before;
      send.wscale     = WSCALE_UNKNOWN;
      send.window     = desc.window;
      send.syn_window = 1'b0;
      send.ts_enabled = desc.ts_present;
      send.ts_recent  = desc.ts_value;
      send.state      = TCP_PICKED;
    end

    // verdict base, before the payload moves next_seq
    s4_next.isn = send.isn;
    if (s3.pkt_class == CLASS_PARTLY_OLD) begin
      s4_next.seq = send.next_seq;
    end else begin
      s4_next.seq = s3.no_data ? desc.seq : s3.data_seq;
    end

    if (s3.rst_valid) begin
      send.state        = TCP_RESET;
      recv.state        = TCP_RESET;
      fields.reset_seen = 1'b1;
    end
    if (s3.window_update) begin
      send.window     = desc.window;
      send.syn_window = desc.flags.syn;
    end
    if (s3.ts_update) begin
      send.ts_recent = desc.ts_value;
    end

    // lane binding by the first classed packet with payload, whatever its class
    if (s3.classed && desc.payload_len != '0 && !send.lane_valid) begin
      send.lane       = desc.port;
      send.lane_valid = 1'b1;
    end

    // payload action, where a direction still without a lane can only be at an in-order fin
    // with no payload, which closes it without an end-of-stream notice because it has no burst
    // a reassembled datagram is never cut through, its payload is already in the pool
    data_class = s3.pkt_class inside {CLASS_IN_ORDER, CLASS_PARTLY_OLD};
    datagram = s3.req.source == SOURCE_FRAG;
    cut = data_class && send.lane_valid && !send.seg_valid && desc.port == send.lane && !datagram;
    quiet_fin = data_class && !send.lane_valid && !send.seg_valid;
    if (cut || quiet_fin) begin
      send.next_seq = s3.end_seq;
      if (desc.flags.fin) begin
        send.state = TCP_CLOSED;
      end
    end
    if (cut) begin
      s4_next.action        = ACTION_CUT;
      s4_next.end_of_stream = desc.flags.fin;
    end else if (((data_class && !quiet_fin) || s3.pkt_class == CLASS_FUTURE) &&
                 !(datagram && old_delete)) begin
      // a datagram that deletes the old flow is not stored, since its one operation is the
      // deletion, and dispatch returns its chain
      s4_next.action = ACTION_STORE;
      s4_next.seg_op = datagram ? SEG_DATAGRAM : SEG_DATA;
    end
    if (s3.pkt_class == CLASS_FUTURE && desc.flags.fin) begin
      send.fin_seen = 1'b1;
    end
    if (s4_next.action != ACTION_NONE) begin
      if (s3.pkt_class == CLASS_PARTLY_OLD) begin
        s4_next.trim   = s3.trim;
        s4_next.length = s3.kept_partly;
      end else begin
        s4_next.length = desc.payload_len;
      end
    end

    if (s3.refresh) begin
      fields.last_seen = s3.now;
    end

    // segment store operations
    if (s3.packet) begin
      if (old_delete) begin
        s4_next.seg_op = SEG_DELETE;
      end else if (s3.rst_valid && (send.seg_valid || recv.seg_valid || (old_open && !s3.fresh)))
      begin
        s4_next.seg_op = SEG_FLUSH_ALL;
      end
    end else begin
      if (s3.req.source == SOURCE_DRAIN) begin
        s4_next.seg_op = SEG_DRAIN_END;
      end else if (s3.req.source == SOURCE_AGE_PROBE) begin
        s4_next.seg_op = old_delete ? SEG_DELETE : SEG_NONE;
      end else if (s3.found && !s3.stale_flush) begin
        s4_next.seg_op = SEG_FLUSH;
      end
    end

    if (s3.packet && !s3.no_record) begin
      if (s3.d) begin
        fields.dir1 = send;
        fields.dir0 = recv;
      end else begin
        fields.dir0 = send;
        fields.dir1 = recv;
      end
    end

    // a deleted record goes back invalid unless it was recreated
    if (s3.delete_flow && !s3.recreate) begin
      fields.valid = 1'b0;
    end

    s4_next.new_record        = s3.record;
    s4_next.new_record.fields = fields;

    if (!s3.packet) begin
      s4_next.dir  = s3.req.ctl.dir;
      s4_next.lane = dir_of(fields.dir0, fields.dir1, s3.req.ctl.dir).lane;
      s4_next.seq  = s3.req.ctl.seq;
    end else if (s3.no_record) begin
      s4_next.dir  = desc.dir;
      s4_next.lane = 1'b0;
      s4_next.seq  = desc.seq;
    end else begin
      s4_next.dir  = s3.d;
      s4_next.lane = send.lane;
    end

    s4_next.event_valid        = s3.event_valid;
    s4_next.event_data.kind    = s3.event_kind;
    s4_next.event_data.flow_id = s3.reason == REASON_TABLE_FULL ? '0 : s3.record.fields.flow_id;
    s4_next.event_data.dir     = s4_next.dir;
    if (s3.packet) begin
      s4_next.event_data.seq    = desc.seq;
      s4_next.event_data.detail = EVENT_DETAIL_W'(desc.payload_len);
    end else begin
      s4_next.event_data.seq    = dir_of(fields.dir0, fields.dir1, s3.req.ctl.dir).next_seq;
      s4_next.event_data.detail = EVENT_DETAIL_W'(s3.req.ctl.detail[BLOCK_PTR_W:0]);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // stage 5: stream offset and write-back
  always_comb begin
    out_next.req           = s4.req;
    out_next.record        = s4.new_record;
    out_next.delete_flow   = s4.delete_flow;
    out_next.recreate      = s4.recreate;
    out_next.pkt_class     = s4.pkt_class;
    out_next.reason        = s4.reason;
    out_next.action        = s4.action;
    out_next.dir           = s4.dir;
    out_next.lane          = s4.lane;
    out_next.seq           = s4.seq;
    out_next.trim          = s4.trim;
    out_next.length        = s4.length;
    out_next.end_of_stream = s4.end_of_stream;
    out_next.abort         = s4.aborted;
    out_next.seg_op        = s4.seg_op;
    out_next.event_valid   = s4.event_valid;
    out_next.event_data    = s4.event_data;
    out_next.seg_dir0      = s4.seg_dir0;
    out_next.seg_dir1      = s4.seg_dir1;
    out_next.prior         = s4.prior;

    // seq - isn - 1
    out_next.offset        = (s4.packet && !s4.no_record) ? s4.seq + ~s4.isn : '0;

    if (s4.packet) begin
      out_next.write_back = s4.new_record != s4.old_record;
    end else begin
      out_next.write_back = s4.found;
    end
  end

  // valid pipe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], port.in_valid};
    end
  end

  // data pipe
  always_ff @(posedge clk) begin
    s3       <= s3_next;
    s4       <= s4_next;
    out_data <= out_next;
  end

  assign port.out_valid = valid_pipe[LATENCY-1];
  assign port.out_data  = out_data;

endmodule
