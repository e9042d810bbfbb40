module cro_tcpst_seq
  import cro_pkg::*;
  import cro_tcpst_pkg::*;
(
    input  logic      clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the pickup bit and the three flow timeouts are read here
    input  cfg_t      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tcpst_in_t in_data,
    output stage2_t   out_data
);

  // sums and differences on the raw record
  typedef struct packed {
    pipe_req_t    req;
    flow_record_t record;
    lookup_e      lookup;
    time_t        now;
    logic         packet;
    logic         d_rec;
    logic         syn_only;
    logic         syn_ack;
    logic         no_data;
    seq_t         data_seq;
    seq_t         seq_before;
    seq_t         end_seq;
    seq_t         send_next;
    seq_t         rst_rel;
    seq_t         recv_window;
    seq_t         ack_rel;
    seq_t         sent_rel;
    logic         retransmit;
    logic         ts_behind;
    time_t        age;
    time_t        timeout;
    logic         closed;
    logic         midstream;
  } stage1_t;

  function automatic logic live(tcp_state_e state);
    return state == TCP_OPEN || state == TCP_PICKED;
  endfunction

  stage1_t s1_next;
  stage1_t s1;
  stage2_t s2_next;

  // the stage blocks copy whole descriptors and directions into locals and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  // stage 1: direction, sums, timeout
  always_comb begin
    tcpst_in_t    in;
    flow_fields_t fields;
    desc_t        desc;
    dir_state_t   send;
    dir_state_t   recv;
    seg_len_t     span;

    in = in_data;
    fields = in.record.fields;
    desc = in.req.desc;

    s1_next.req = in.req;
    s1_next.record = in.record;
    s1_next.lookup = in.lookup;
    s1_next.now = in.now;
    s1_next.packet = in.req.source inside {SOURCE_PORT0, SOURCE_PORT1, SOURCE_FRAG};
    s1_next.midstream = cfg.midstream_pickup;

    s1_next.d_rec = desc.dir ^ fields.initiator;
    send = dir_of(fields.dir0, fields.dir1, s1_next.d_rec);
    recv = dir_of(fields.dir0, fields.dir1, !s1_next.d_rec);

    s1_next.syn_only = desc.flags.syn && !desc.flags.ack;
    s1_next.syn_ack = desc.flags.syn && desc.flags.ack;
    s1_next.no_data = desc.payload_len == '0 && !desc.flags.fin;

    // payload of a syn starts after the syn's own sequence number
    s1_next.data_seq = desc.seq + SEQ_W'(desc.flags.syn);
    s1_next.seq_before = desc.seq - seq_t'(1);
    span = SEG_LEN_W'(desc.payload_len) + SEG_LEN_W'(desc.flags.syn) + SEG_LEN_W'(desc.flags.fin);
    s1_next.end_seq = desc.seq + SEQ_W'(span);
    s1_next.send_next = send.next_seq;
    s1_next.rst_rel = desc.seq - send.next_seq;

    // the window field of a syn is never scaled
    if (recv.state == TCP_NONE) begin
      s1_next.recv_window = MAX_WINDOW;
    end else if (recv.syn_window) begin
      s1_next.recv_window = SEQ_W'(recv.window);
    end else if (recv.wscale == WSCALE_UNKNOWN) begin
      s1_next.recv_window = MAX_WINDOW;
    end else begin
      s1_next.recv_window = SEQ_W'(recv.window) << recv.wscale;
    end

    // ack - isn - 1 and next_seq - isn - 1, so an ack of the syn may reach the peer's next_seq
    s1_next.ack_rel = desc.ack + ~recv.isn;
    s1_next.sent_rel = recv.next_seq + ~recv.isn;
    s1_next.retransmit = desc.seq == send.isn;
    s1_next.ts_behind = (desc.ts_value - send.ts_recent) >= 32'h8000_0000;

    s1_next.age = in.now - fields.last_seen;
    s1_next.closed = fields.reset_seen ||
        (fields.dir0.state == TCP_CLOSED && fields.dir1.state == TCP_CLOSED);
    if (s1_next.closed) begin
      s1_next.timeout = cfg.close_timeout;
    end else if (!live(fields.dir0.state) && !live(fields.dir1.state)) begin
      s1_next.timeout = cfg.half_open_timeout;
    end else begin
      s1_next.timeout = cfg.idle_timeout;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // stage 2: serial and window comparisons
  always_comb begin
    seq_t rel;
    seq_t end_rel;

    s2_next.req = s1.req;
    s2_next.record = s1.record;
    s2_next.lookup = s1.lookup;
    s2_next.now = s1.now;
    s2_next.packet = s1.packet;
    s2_next.d_rec = s1.d_rec;
    s2_next.syn_only = s1.syn_only;
    s2_next.syn_ack = s1.syn_ack;
    s2_next.no_data = s1.no_data;
    s2_next.data_seq = s1.data_seq;
    s2_next.seq_before = s1.seq_before;
    s2_next.end_seq = s1.end_seq;
    s2_next.peer_acked = s1.ack_rel <= s1.sent_rel;
    s2_next.retransmit = s1.retransmit;
    s2_next.ts_behind = s1.ts_behind;
    s2_next.closed = s1.closed;
    s2_next.midstream = s1.midstream;

    // a timeout of zero never expires
    s2_next.expired = s1.timeout != '0 && s1.age > s1.timeout;

    rel = s1.data_seq - s1.send_next;
    end_rel = s1.end_seq - s1.send_next;
    s2_next.rel_zero = rel == '0;
    s2_next.rel_behind = rel[SEQ_W-1];
    s2_next.partly_new = !end_rel[SEQ_W-1] && end_rel != '0;
    s2_next.fits_window = end_rel <= s1.recv_window;

    // s + L at or after n, which for a closed direction is one past its fin
    s2_next.beyond_fin = s1.req.desc.flags.fin ? s2_next.partly_new : !end_rel[SEQ_W-1];

    s2_next.rst_exact = s1.rst_rel == '0;
    s2_next.rst_in_window = !s1.rst_rel[SEQ_W-1] && s1.rst_rel != '0 && s1.rst_rel < s1.recv_window;

    // the old part of a partly old segment is never longer than its payload
    s2_next.trim = s1.send_next[FRAME_LEN_W-1:0] - s1.data_seq[FRAME_LEN_W-1:0];
  end

  always_ff @(posedge clk) begin
    s1       <= s1_next;
    out_data <= s2_next;
  end

endmodule
