module cro_parse_readout
  import cro_pkg::*;
  import cro_parse_pkg::*;
#(
    parameter bit FRAG_PAYLOAD = 1'b0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       commit_valid,
    input  commit_t    commit,
    input  logic       verdict_valid,
    output logic       verdict_ready,
    input  verdict_t   verdict,
    output logic       ring_re,
    output ring_ptr_t  ring_raddr,
    input  data_t      ring_rdata,
    output logic       done_valid,
    output port_slot_t done_slot,
    output logic       pt_valid,
    input  logic       pt_ready,
    output data_t      pt_data,
    output keep_t      pt_keep,
    output logic       pt_last,
    output pt_user_t   pt_user,
    output logic       cut_valid,
    input  logic       cut_ready,
    output data_t      cut_data,
    output keep_t      cut_keep,
    output logic       cut_last,
    output pay_meta_t  cut_meta,
    output logic       store_valid,
    input  logic       store_ready,
    output data_t      store_data,
    output keep_t      store_keep,
    output logic       store_last,
    output pay_meta_t  store_meta,
    output logic       frag_valid,
    input  logic       frag_ready,
    output data_t      frag_data,
    output keep_t      frag_keep,
    output logic       frag_last,
    output pay_meta_t  frag_meta
);

  localparam int CTX_DEPTH = 4;
  localparam int CTX_COUNT_W = $clog2(CTX_DEPTH + 1);
  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int BEAT_W = DATA_W + BEAT_CTL_W;
  localparam int PT_W = DATA_W + KEEP_W + 1 + PT_USER_W;
  localparam int PAY_W = DATA_W + KEEP_W + 1 + PAY_META_W;
  localparam logic [14:0] BEAT_MASK = 15'(BEAT_BYTES - 1);

  // per-slot facts written when the frame is parsed
  logic info_read;
  port_slot_t info_raddr;
  info_t info_rdata;

  cro_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(PORT_SLOTS)
  ) u_info_ram (
      .clk  (clk),
      .we   (commit_valid && commit.kind != SLOT_DROP),
      .waddr(port_slot_t'(commit.desc.slot)),
      .wdata(commit.info),
      .re   (info_read),
      .raddr(info_raddr),
      .rdata(info_rdata)
  );

  // bypass packets in arrival order
  logic bypass_valid;
  logic bypass_pop;
  port_slot_t bypass_slot;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // queues and buffers below are sized or gated so they never refuse, the checker asserts it
  logic bypass_in_ready;
  logic [PORT_SLOT_W:0] bypass_count;
  logic ctx_in_ready;
  logic beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(PORT_SLOT_W),
      .DEPTH(PORT_SLOTS)
  ) u_bypass_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_valid && (commit.kind == SLOT_BYPASS || commit.kind == SLOT_FRAG)),
      .in_ready (bypass_in_ready),
      .in_data  (port_slot_t'(commit.desc.slot)),
      .out_valid(bypass_valid),
      .out_ready(bypass_pop),
      .out_data (bypass_slot),
      .count    (bypass_count)
  );

  // verdicts in pipeline order
  logic head_valid;
  logic head_pop;
  verdict_t head_verdict;

  cro_fifo_direct #(
      .WIDTH(VERDICT_W),
      .DEPTH(PORT_SLOTS)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (verdict_valid),
      .in_ready (verdict_ready),
      .in_data  (verdict),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_verdict)
  );

  // stage r0: pick the next packet and read its slot facts
  logic [CTX_COUNT_W-1:0] ctx_count;
  logic r1_valid;
  logic r1_bypass;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // slot and lane of the verdict are not needed past the pick
  verdict_t r1_verdict;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  port_slot_t r1_slot;
  logic prefer_bypass;
  logic ctx_room;

  assign ctx_room = ctx_count + CTX_COUNT_W'(r1_valid) < CTX_DEPTH[CTX_COUNT_W-1:0];

  always_comb begin
    bypass_pop = 1'b0;
    head_pop   = 1'b0;
    if (ctx_room) begin
      if (bypass_valid && (prefer_bypass || !head_valid)) begin
        bypass_pop = 1'b1;
      end else if (head_valid) begin
        head_pop = 1'b1;
      end
    end
  end

  assign info_read  = bypass_pop || head_pop;
  assign info_raddr = bypass_pop ? bypass_slot : port_slot_t'(head_verdict.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      prefer_bypass <= 1'b0;
    end else begin
      r1_valid <= info_read;
      if (info_read) begin
        prefer_bypass <= head_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info_read) begin
      r1_bypass <= bypass_pop;
      r1_verdict <= head_verdict;
      r1_slot <= info_raddr;
    end
  end

  // stage r1: packet context
  pkt_ctx_t r1_ctx;

  always_comb begin
    logic [14:0] first_byte;
    logic [14:0] end_byte;
    logic [8:0] first_beat;
    logic [8:0] end_beat;
    logic [8:0] pay_beats;
    logic dest;
    logic frag_dest;
    frame_len_t trim;
    frame_len_t length;
    r1_ctx = '0;
    frag_dest = FRAG_PAYLOAD && r1_bypass && info_rdata.frag;
    trim = frag_dest ? '0 : r1_verdict.trim;
    length = frag_dest ? info_rdata.frag_len : r1_verdict.length;
    first_byte = 15'(info_rdata.payload_start) + 15'(trim);
    end_byte = first_byte + 15'(length) - 15'd1;
    first_beat = 9'(first_byte >> BEAT_BYTES_W);
    end_beat = 9'(end_byte >> BEAT_BYTES_W);
    pay_beats = 9'((15'(length) + BEAT_MASK) >> BEAT_BYTES_W);
    dest = frag_dest
        || (!r1_bypass && (r1_verdict.action == ACTION_CUT || r1_verdict.action == ACTION_STORE));

    r1_ctx.slot = r1_slot;
    r1_ctx.ring_start = info_rdata.ring_start;
    r1_ctx.beats = 8'((15'(info_rdata.frame_len) + BEAT_MASK) >> BEAT_BYTES_W);
    r1_ctx.last_bytes = info_rdata.frame_len[BEAT_BYTES_W-1:0];
    if (r1_bypass) begin
      r1_ctx.user.reason = info_rdata.reason;
    end else begin
      r1_ctx.user.flow_valid = r1_verdict.flow_valid;
      r1_ctx.user.flow_id = r1_verdict.flow_id;
      r1_ctx.user.dir = r1_verdict.dir;
      r1_ctx.user.reason = r1_verdict.reason;
    end
    r1_ctx.has_payload = dest && length != '0;
    r1_ctx.close_only = dest && !frag_dest && length == '0
        && (r1_verdict.end_of_stream || r1_verdict.abort);
    r1_ctx.to_store = !frag_dest && r1_verdict.action == ACTION_STORE;
    r1_ctx.to_frag = frag_dest;
    r1_ctx.shift = first_byte[BEAT_BYTES_W-1:0];
    r1_ctx.pay_first = 8'(first_beat) + 8'(first_byte[BEAT_BYTES_W-1:0] != '0);
    r1_ctx.pay_end = 8'(end_beat);
    r1_ctx.flush = first_byte[BEAT_BYTES_W-1:0] != '0 && end_beat - first_beat + 9'd1 == pay_beats;
    r1_ctx.final_bytes = {length[BEAT_BYTES_W-1:0] == '0, length[BEAT_BYTES_W-1:0]};
    r1_ctx.meta.flow_id = r1_verdict.flow_id;
    r1_ctx.meta.dir = r1_verdict.dir;
    r1_ctx.meta.offset = r1_verdict.offset;
    r1_ctx.meta.length = r1_verdict.length;
    r1_ctx.meta.plan = r1_verdict.plan;
    r1_ctx.meta.gap = r1_verdict.gap;
    r1_ctx.meta.end_of_stream = r1_verdict.end_of_stream;
    r1_ctx.meta.abort = r1_verdict.abort;

    // fragment beats carry the header length, the tcp data offset and the slot
    if (frag_dest) begin
      r1_ctx.meta = '0;
      r1_ctx.meta.offset = {20'b0, info_rdata.frag_data_offset, info_rdata.frag_l3_len};
      r1_ctx.meta.length = length;
      r1_ctx.meta.plan = PLAN_W'(r1_slot);
    end
  end

  logic ctx_valid;
  logic ctx_pop;
  pkt_ctx_t ctx;

  cro_fifo #(
      .WIDTH(PKT_CTX_W),
      .DEPTH(CTX_DEPTH)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r1_valid),
      .in_ready (ctx_in_ready),
      .in_data  (r1_ctx),
      .out_valid(ctx_valid),
      .out_ready(ctx_pop),
      .out_data (ctx),
      .count    (ctx_count)
  );

  // stage r2: one ring read per beat
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic r3_valid;
  beat_ctl_t r2_ctl;
  beat_ctl_t r3_ctl;
  logic [7:0] beat_idx;
  logic issue;
  logic beat_last;

  assign issue = ctx_valid && beat_count + BEAT_COUNT_W'(r3_valid) < BEAT_DEPTH[BEAT_COUNT_W-1:0];
  assign beat_last = beat_idx + 8'd1 >= ctx.beats;
  assign ctx_pop = issue && beat_last;
  assign ring_re = issue;
  assign ring_raddr = ctx.ring_start + RING_PTR_W'(beat_idx);

  always_comb begin
    logic in_range;
    in_range = beat_idx >= ctx.pay_first && beat_idx <= ctx.pay_end;
    r2_ctl.last = beat_last;
    r2_ctl.bytes = (beat_last && ctx.last_bytes != '0) ? 7'(ctx.last_bytes) : 7'(BEAT_BYTES);
    r2_ctl.user = ctx.user;
    r2_ctl.pay_emit = ctx.has_payload && in_range;
    r2_ctl.pay_final = ctx.has_payload && in_range && beat_idx == ctx.pay_end && !ctx.flush;
    r2_ctl.pay_close = ctx.close_only && beat_last;
    r2_ctl.flush_after = ctx.has_payload && ctx.flush && beat_idx == ctx.pay_end;
    r2_ctl.to_store = ctx.to_store;
    r2_ctl.to_frag = ctx.to_frag;
    r2_ctl.shift = ctx.shift;
    r2_ctl.final_bytes = ctx.final_bytes;
    r2_ctl.meta = ctx.meta;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_idx   <= '0;
      r3_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      if (issue) begin
        beat_idx <= beat_last ? '0 : beat_idx + 8'd1;
      end
      r3_valid   <= issue;
      done_valid <= issue && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r3_ctl <= r2_ctl;
    end
    if (issue && beat_last) begin
      done_slot <= ctx.slot;
    end
  end

  // stage r3: ring data joins its control
  logic beat_valid;
  logic beat_pop;
  data_t beat_data;
  beat_ctl_t beat_ctl;

  cro_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r3_valid),
      .in_ready (beat_in_ready),
      .in_data  ({ring_rdata, r3_ctl}),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data ({beat_data, beat_ctl}),
      .count    (beat_count)
  );

  // stage r4: realign and hand to the output buffers
  logic pt_in_ready;
  logic cut_in_ready;
  logic store_in_ready;
  logic frag_in_ready;
  logic pt_push;
  logic cut_push;
  logic store_push;
  logic frag_push;
  data_t prev_data;
  logic flush_pending;
  logic flush_to_store;
  logic flush_to_frag;
  logic [5:0] flush_shift;
  logic [6:0] flush_bytes;
  pay_meta_t flush_meta;
  logic head_pay;
  logic head_pay_ready;
  logic flush_ready;
  logic flush_emit;
  data_t pay_data;
  keep_t pay_keep;
  logic pay_last;
  pay_meta_t pay_meta;

  assign head_pay = beat_ctl.pay_emit || beat_ctl.pay_close;
  assign head_pay_ready = beat_ctl.to_frag ? frag_in_ready
      : beat_ctl.to_store ? store_in_ready : cut_in_ready;
  assign flush_ready = flush_to_frag ? frag_in_ready : flush_to_store ? store_in_ready : cut_in_ready;

  // A payload that ends inside the ring beat which also completes the previous payload beat
  // needs one beat more than it has ring reads. That beat waits in flush_pending and leaves with
  // the next frame's first beat, which never carries payload, or alone.
  always_comb begin
    beat_pop   = 1'b0;
    flush_emit = 1'b0;
    if (flush_pending) begin
      if (flush_ready) begin
        flush_emit = 1'b1;
        beat_pop   = beat_valid && !head_pay && pt_in_ready;
      end
    end else if (beat_valid && pt_in_ready && (!head_pay || head_pay_ready)) begin
      beat_pop = 1'b1;
    end
  end

  always_comb begin
    logic [2*DATA_W-1:0] joined;
    pay_data = '0;
    pay_keep = '0;
    pay_last = 1'b0;
    pay_meta = beat_ctl.meta;
    joined   = {beat_data, prev_data};
    if (flush_emit) begin
      pay_data = prev_data >> {flush_shift, 3'b000};
      pay_keep = keep_of(flush_bytes);
      pay_last = 1'b1;
      pay_meta = flush_meta;
    end else if (beat_ctl.pay_close) begin
      pay_last = 1'b1;
    end else begin
      if (beat_ctl.shift == '0) begin
        pay_data = beat_data;
      end else begin
        pay_data = DATA_W'(joined >> {beat_ctl.shift, 3'b000});
      end
      pay_keep = beat_ctl.pay_final ? keep_of(beat_ctl.final_bytes) : '1;
      pay_last = beat_ctl.pay_final;
    end
  end

  assign pt_push = beat_pop;
  assign cut_push = (flush_emit && !flush_to_store && !flush_to_frag)
      || (beat_pop && head_pay && !beat_ctl.to_store && !beat_ctl.to_frag);
  assign store_push = (flush_emit && flush_to_store) || (beat_pop && head_pay && beat_ctl.to_store);
  assign frag_push = (flush_emit && flush_to_frag) || (beat_pop && head_pay && beat_ctl.to_frag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
    end else if (beat_pop && beat_ctl.flush_after) begin
      flush_pending <= 1'b1;
    end else if (flush_emit) begin
      flush_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      prev_data <= beat_data;
    end
    if (beat_pop && beat_ctl.flush_after) begin
      flush_to_store <= beat_ctl.to_store;
      flush_to_frag <= beat_ctl.to_frag;
      flush_shift <= beat_ctl.shift;
      flush_bytes <= beat_ctl.final_bytes;
      flush_meta <= beat_ctl.meta;
    end
  end

  // output buffers
  cro_skid #(
      .WIDTH(PT_W)
  ) u_pt_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pt_push),
      .in_ready (pt_in_ready),
      .in_data  ({beat_data, keep_of(beat_ctl.bytes), beat_ctl.last, beat_ctl.user}),
      .out_valid(pt_valid),
      .out_ready(pt_ready),
      .out_data ({pt_data, pt_keep, pt_last, pt_user})
  );

  cro_skid #(
      .WIDTH(PAY_W)
  ) u_cut_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cut_push),
      .in_ready (cut_in_ready),
      .in_data  ({pay_data, pay_keep, pay_last, pay_meta}),
      .out_valid(cut_valid),
      .out_ready(cut_ready),
      .out_data ({cut_data, cut_keep, cut_last, cut_meta})
  );

  cro_skid #(
      .WIDTH(PAY_W)
  ) u_store_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store_push),
      .in_ready (store_in_ready),
      .in_data  ({pay_data, pay_keep, pay_last, pay_meta}),
      .out_valid(store_valid),
      .out_ready(store_ready),
      .out_data ({store_data, store_keep, store_last, store_meta})
  );

  cro_skid #(
      .WIDTH(PAY_W)
  ) u_frag_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frag_push),
      .in_ready (frag_in_ready),
      .in_data  ({pay_data, pay_keep, pay_last, pay_meta}),
      .out_valid(frag_valid),
      .out_ready(frag_ready),
      .out_data ({frag_data, frag_keep, frag_last, frag_meta})
  );

endmodule
