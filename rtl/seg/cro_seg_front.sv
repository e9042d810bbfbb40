module cro_seg_front
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter  int SEGMENTS = SEG_ENTRIES,
    parameter  int SEQ_BITS = SEQ_W,
    parameter  int LINES    = 32,
    parameter  bit STORES   = 1'b1,
    localparam int LINE_W   = $clog2(LINES)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // requests, highest priority first
    input  logic                       fill_valid,
    input  seg_ptr_t                   fill_array,
    input  seg_array_t                 fill_image,
    output logic                       fill_ready,
    input  logic                       evict_valid,
    input  seg_ptr_t                   evict_array,
    output logic                       evict_ready,
    input  logic                       retry_valid,
    input  seg_req_t                   retry_req,
    output logic                       retry_ready,
    input  logic                       commit_valid,
    input  seg_commit_t                commit,
    output logic                       commit_ready,
    input  logic                       report_valid,
    input  seg_req_t                   report_req,
    output logic                       report_ready,
    input  logic                       count_valid,
    input  seg_req_t                   count_req,
    output logic                       count_ready,
    input  logic                       pop_valid,
    input  seg_req_t                   pop_req,
    output logic                       pop_ready,
    input  logic                       op_valid,
    input  seg_op_t                    op,
    output logic                       op_ready,
    output logic                       delete_room,
    output logic                       data_room,
    input  logic                       room,
    input  logic                       back_room,
    input  logic                       gram_room,
    input  logic                       push_room,
    output logic       [4:0]           push_owed,
    input  logic                       park_room,
    input  logic                       dying_room,
    input  logic       [4:0]           end_free,
    // cache state for the miss engine
    output logic                       commit_done,
    output logic                       fill_done,
    output seg_ptr_t   [LINES-1:0]     line_array,
    output logic       [LINES-1:0]     line_valid,
    output logic                       park_valid,
    output seg_req_t                   park_req,
    output logic                       evicted_valid,
    output seg_ptr_t                   evicted_array,
    output logic                       evicted_dirty,
    output logic                       evicted_direct,
    output seg_array_t                 evicted_image,
    input  logic                       writeback_free,
    output logic                       writeback_claim,
    output seg_ptr_t                   fill_select,
    // plan builder
    output logic                       build_valid,
    output seg_build_t                 build,
    // results and side effects
    output logic                       res_valid,
    output seg_res_t                   res,
    output logic                       res_datagram,
    output logic                       push_valid,
    output logic                       push_lane,
    output seg_ptr_t                   push_array,
    output logic                       drain_valid,
    output logic                       drain_lane,
    output drain_t                     drain,
    output logic                       end_valid,
    output logic                       end_lane,
    output drain_t                     end_drain,
    output logic                       extend_valid,
    output logic                       extend_lane,
    output flow_id_t                   extend_flow_id,
    output logic                       extend_dir,
    output seq_t                       extend_stop,
    output logic                       extend_end_of_stream,
    output logic                       extend_abort,
    output logic                       finish_valid,
    output logic                       finish_lane,
    output flow_id_t                   finish_flow_id,
    output logic                       finish_dir,
    output logic                       publish_valid,
    output plan_seq_t                  publish_plan,
    output publish_t                   publish,
    output plan_t                      publish_read_plan,
    input  publish_t                   publish_read,
    input  logic       [LINES-1:0]     line_busy,
    output logic       [LINES-1:0]     pipe_lines,
    output logic                       pop_done,
    output logic                       pop_done_lane,
    output logic                       link_done,
    output logic                       link_done_lane,
    output seg_ptr_t                   link_done_next,
    output logic                       free_root_valid,
    output node_ptr_t                  free_root,
    output logic                       free_array_valid,
    output seg_ptr_t                   free_array,
    output logic       [1:0]           dying_add,
    output logic                       dying_cancel,
    output logic                       dying_release,
    output flow_id_t                   dying_flow_id,
    output logic                       track_valid,
    output flow_id_t                   track_flow_id,
    output logic                       track_dir,
    output logic       [BLOCK_PTR_W:0] track_blocks,
    output logic                       track_keyed,
    output seg_tag_t                   track_tag,
    output logic                       event_valid,
    output event_t                     event_data
);

  logic       [LINES-1:0]  line_dirty;

  // stage registers
  logic                    s1_valid;
  seg_req_t                s1_req;
  logic                    s2_valid;
  seg_req_t                s2_req;
  logic       [LINE_W-1:0] s2_line;
  logic                    s2_install;
  logic                    s2_replace;
  logic       [LINE_W-1:0] s1_line;
  logic                    s1_hit;
  logic                    s1_install;
  logic                    s1_new;
  logic                    s1_replace;
  logic                    s1_conflict;
  logic                    s1_park;
  logic                    s1_go;
  logic                    s3_valid;
  seg_req_t                s3_req;
  logic       [LINE_W-1:0] s3_line;
  logic                    s3_install;
  logic                    s3_replace;

  seg_array_t              ram_rdata;
  logic                    ram_we;
  logic       [LINE_W-1:0] ram_waddr;
  seg_array_t              ram_wdata;

  // request selection
  logic                    again_in;
  seg_req_t                again_in_req;
  logic                    again_valid_q;
  logic                    again_ready;
  seg_req_t                again_req;
  logic                    again_free;
  logic                    park_delete;
  logic                    parked_valid;
  logic                    parked_ready;
  seg_req_t                parked_req;
  logic                    parked_room;
  seg_req_t                pick;
  logic                    pick_valid;
  logic                    take;
  seg_req_t                op_req;
  seg_req_t                commit_req;
  seg_req_t                rerun_req;

  always_comb begin
    op_req         = '0;
    op_req.kind    = REQ_OP;
    op_req.op      = op;
    op_req.array   = op.op == SEG_DRAIN_END ? op.detail[SEG_PTR_W-1:0] : op.seg_ptr;
    op_req.peer    = 1'b0;
    op_req.carry_seg_ptr   = op.seg_ptr;
    op_req.carry_seg_valid = op.seg_valid;
    op_req.carry_next_seq  = op.next_seq;
    op_req.carry_hold      = 1'b0;
    rerun_req                 = '0;
    rerun_req.kind            = REQ_OP;
    rerun_req.op              = commit.op;
    rerun_req.array           = commit.array;
    rerun_req.carry_seg_ptr   = commit.array;
    rerun_req.carry_seg_valid = 1'b1;
    rerun_req.carry_next_seq  = commit.op.next_seq;
    rerun_req.trim            = commit.trim;
    commit_req       = '0;
    commit_req.kind  = REQ_COMMIT;
    commit_req.op    = commit.op;
    commit_req.array = commit.array;
  end

  // Every deletion or valid rst in flight may still queue a stream end for each direction, and
  // every data operation one for its own, because its bytes may reach its own or a held fin.
  // Each is admitted only while the queues of stream ends have room for all of them.
  logic       [5:0]        ends_owed;
  logic       [1:0]        ends_done;
  logic                    end_room;

  assign end_room = ends_owed + 6'd2 <= 6'(end_free);

  // A stream end in stage 4 has already left ends_owed but is not yet counted by its queue, so
  // the room shown to dispatch includes it. That room then falls only when an operation is taken.
  assign data_room = ends_owed + 6'd2 + 6'(end_valid) <= 6'(end_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_owed <= '0;
    end else begin
      ends_owed <= ends_owed + (op_ready && op.op inside {SEG_FLUSH_ALL, SEG_DELETE} ? 6'd2 : '0) +
          6'(op_ready && stores_payload(op.op)) - 6'(ends_done);
    end
  end

  // fixed priority, stalled as a whole while stage 1 waits
  assign take = rst_n && pick_valid && (!s1_valid || s1_go || s1_park);

  always_comb begin
    pick_valid   = 1'b1;
    pick         = '0;
    fill_ready   = 1'b0;
    evict_ready  = 1'b0;
    retry_ready  = 1'b0;
    again_ready  = 1'b0;
    parked_ready = 1'b0;
    commit_ready = 1'b0;
    report_ready = 1'b0;
    count_ready  = 1'b0;
    pop_ready    = 1'b0;
    op_ready     = 1'b0;
    if (fill_valid) begin
      pick.kind  = REQ_FILL;
      pick.array = fill_array;
      fill_ready = take;
    end else if (evict_valid) begin
      pick.kind   = REQ_EVICT;
      pick.array  = evict_array;
      evict_ready = take;
    end else if (commit_valid && push_room && (commit.outcome != STORE_FLUSHED || again_free))
    begin
      pick         = commit_req;
      commit_ready = take;
    end else if (retry_valid && retry_req.kind != REQ_OP && push_room &&
                 (retry_req.kind != REQ_COMMIT || commit.outcome != STORE_FLUSHED || again_free))
    begin
      // Retries that never go round again come before the second passes. An operation on a line
      // whose plan is being built goes round until the commit, which is a retry when its array
      // was evicted during the build.
      pick        = retry_req;
      retry_ready = take;
    end else if (again_valid_q) begin
      pick        = again_req;
      again_ready = take;
    end else if (parked_valid && dying_room && push_room) begin
      pick         = parked_req;
      parked_ready = take;
    end else if (retry_valid) begin
      pick        = retry_req;
      retry_ready = take;
    end else if (count_valid && push_room) begin
      pick        = count_req;
      count_ready = take;
    end else if (report_valid && push_room) begin
      pick         = report_req;
      report_ready = take;
    end else if (pop_valid && park_room) begin
      pick      = pop_req;
      pop_ready = take;
    end else if (op_valid && room && again_free && (back_room || !stores_payload(op.op)) &&
                 (gram_room || op.op != SEG_DATAGRAM) &&
                 (end_room || !(op.op inside {SEG_FLUSH_ALL, SEG_DELETE} ||
                                stores_payload(op.op))) &&
                 (parked_room || op.op != SEG_DELETE)) begin
      pick     = op_req;
      op_ready = take;
    end else begin
      pick_valid = 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // a deletion or valid rst with a peer to flush can push twice, and so can a commit that
  // flushed, whose packet goes round again
  function automatic logic [1:0] pushes(seg_req_t request, seg_commit_t held);
    case (request.kind)
      REQ_OP: begin
        return 2'd1 + 2'(!request.peer && request.op.op inside {SEG_FLUSH_ALL, SEG_DELETE} &&
                         (request.op.peer_seg_valid || request.op.peer_open));
      end
      REQ_COMMIT: return 2'd1 + 2'(held.outcome == STORE_FLUSHED);
      REQ_REPORT, REQ_COUNT: return 2'd1;
      REQ_POP, REQ_EVICT, REQ_FILL, REQ_LINK, REQ_UNLINK: return 2'd0;
      default: return 2'd0;
    endcase
  endfunction

  // a drain-done report of a stream end names no array
  function automatic logic leafless(logic [31:0] detail);
    drain_done_t report;
    report = drain_done_t'(detail);
    return report.leafless;
  endfunction

  // a data operation of a direction without an array needs no line
  function automatic logic needs_line(seg_req_t request, seg_commit_t held);
    if (request.kind == REQ_OP) begin
      return (request.op.op == SEG_DRAIN_END && !leafless(request.op.detail)) ||
          (request.op.op != SEG_DRAIN_END &&
           (request.peer ? request.op.peer_seg_valid : request.op.seg_valid));
    end
    if (request.kind == REQ_COMMIT) begin
      return !held.new_array || held.outcome == STORE_DONE;
    end
    return request.kind != REQ_FILL;
  endfunction

  // the array a request works on, or a new one when the request has no line of its own
  function automatic seg_array_t line_image(seg_array_t line_read, logic start_new,
                                            seg_op_t owner);
    seg_array_t built;
    built = line_read;
    if (start_new) begin
      built                  = '0;
      built.header.flow_id   = owner.flow_id;
      built.header.dir       = owner.dir;
      built.header.lane      = owner.lane;
      built.header.isn       = owner.isn;
      built.header.next_seq  = owner.next_seq;
      // a gap owed by the record goes to the first drain, which counts no bytes for it
      built.header.delivered = owner.next_seq;
      built.header.drain_gap = owner.gap;
      built.header.ctx_valid = owner.ctx_valid;
    end
    return built;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1: tags, conflicts with the lines in flight, park on a miss
  assign s1_line = s1_req.array[LINE_W-1:0];
  assign s1_hit = line_valid[s1_line] && line_array[s1_line] == s1_req.array;
  // A new array replaces a dirty line in place while the write-back buffer is free, so the
  // commit that holds the plan builder never waits for a fetch slot.
  assign s1_new = s1_req.kind == REQ_COMMIT && commit.new_array && commit.outcome == STORE_DONE &&
      !line_busy[s1_line];
  assign s1_replace = s1_new && line_valid[s1_line] && line_dirty[s1_line] && writeback_free;
  assign s1_install = s1_req.kind == REQ_FILL ||
      (s1_new && (!line_valid[s1_line] || !line_dirty[s1_line] || writeback_free));
  // The line is written at the end of stage 3, and a read in the cycle of that write returns the
  // old contents, so stage 1 waits while stage 2 or 3 holds its line. The tag and flags change
  // at the same edge.
  assign s1_conflict = (s2_valid && s2_line == s1_line) || (s3_valid && s3_line == s1_line);
  assign s1_park = s1_valid && needs_line(s1_req, commit) && !s1_hit && !s1_install;
  assign s1_go = s1_valid && !s1_conflict && !s1_park;

  assign park_valid = s1_park;
  assign writeback_claim = s1_go && s1_replace;

  // lines that a request in stages 1 to 3 may still install or change
  always_comb begin
    pipe_lines = '0;
    if (s1_valid) begin
      pipe_lines[s1_line] = 1'b1;
    end
    if (s2_valid) begin
      pipe_lines[s2_line] = 1'b1;
    end
    if (s3_valid) begin
      pipe_lines[s3_line] = 1'b1;
    end
  end
  assign park_req = s1_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (take) begin
        s1_valid <= 1'b1;
      end else if (s1_go || s1_park) begin
        s1_valid <= 1'b0;
      end
      s2_valid <= s1_go;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_req <= pick;
    end
    if (s1_go) begin
      s2_req     <= s1_req;
      s2_line    <= s1_line;
      s2_install <= s1_install;
      s2_replace <= s1_replace;
    end
  end

  // array cache data, one line per segment array
  cro_ram_1r1w #(
      .WIDTH(ARRAY_BITS),
      .DEPTH(LINES)
  ) u_lines (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (s1_go),
      .raddr(s1_line),
      .rdata(ram_rdata)
  );

  // stage 2: owner test and case decision
  seg_array_t s2_read;
  /* verilator lint_off UNUSEDSIGNAL */
  seg_array_t s2_image;
  /* verilator lint_on UNUSEDSIGNAL */
  decide_t    s2_decision;
  seq_t       s2_pkt_stop;
  logic       s2_in_order;
  logic       s2_cut;
  logic       s2_fresh;
  logic       s2_owned;
  logic       s2_stale;
  logic       s2_on_line;
  seg_op_t    s2_fresh_op;

  // a fill brings its own image, which is taken here, so its slot is released from stage 2
  assign s2_read = s2_req.kind == REQ_FILL ? fill_image : ram_rdata;

  // an operation whose record names an array that was freed since finds another owner's line
  assign s2_owned = ram_rdata.header.live && ram_rdata.header.flow_id == s2_req.op.flow_id &&
      ram_rdata.header.dir == (s2_req.peer ? !s2_req.op.dir : s2_req.op.dir);
  assign s2_stale = s2_req.kind == REQ_OP && needs_line(s2_req, commit) && !s2_owned;

  // requests without a line of their own write nothing back
  assign s2_on_line = s2_req.kind == REQ_FILL ||
      (s2_req.kind == REQ_COMMIT && commit.new_array) || needs_line(s2_req, commit);
  assign s2_fresh = s2_req.kind != REQ_FILL && ((s2_req.kind == REQ_COMMIT && commit.new_array) ||
      !needs_line(s2_req, commit) || (s2_stale && stores_payload(s2_req.op.op)));
  assign s2_fresh_op = s2_req.kind == REQ_COMMIT ? commit.op : s2_req.op;
  assign s2_image = line_image(s2_read, s2_fresh, s2_fresh_op);

  cro_seg_decide #(
      .SEGMENTS(SEGMENTS),
      .SEQ_BITS(SEQ_BITS)
  ) u_decide (
      .next_seq(s2_image.header.next_seq),
      .seq     (s2_req.op.seq),
      .length  (s2_req.op.length),
      .count   (s2_image.header.count),
      .entries (s2_image.entries),
      .close   (s2_req.close),
      .decision(s2_decision)
  );

  assign s2_pkt_stop = s2_req.op.seq + seq_t'(s2_req.op.length);
  assign s2_in_order = s2_req.op.seq == s2_image.header.next_seq;
  // a datagram's payload is already in the pool, so it is never cut through
  assign s2_cut = s2_req.op.op == SEG_DATA && s2_in_order && s2_image.header.drain == DRAIN_NONE &&
      !s2_image.header.flushing && s2_req.op.port == s2_req.op.lane &&
      s2_image.header.delivered == s2_image.header.next_seq && !s2_image.header.drain_gap &&
      s2_req.trim == '0 && !s2_decision.overlap_valid[0] && s2_req.op.length != '0;

  assign fill_done   = s2_valid && s2_req.kind == REQ_FILL;
  assign fill_select = s2_req.array;

  // decision registers
  seg_array_t s3_read;
  decide_t    decision;
  seq_t       pkt_stop;
  logic       in_order;
  logic       cut;
  logic       fresh;
  logic       stale;
  logic       on_line;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_req     <= s2_req;
      s3_line    <= s2_line;
      s3_install <= s2_install;
      s3_replace <= s2_replace;
      s3_read    <= s2_read;
      decision   <= s2_decision;
      pkt_stop   <= s2_pkt_stop;
      in_order   <= s2_in_order;
      cut        <= s2_cut;
      fresh      <= s2_fresh;
      stale      <= s2_stale;
      on_line    <= s2_on_line;
    end
  end

  // stage 3: the request applied to the line
  seg_array_t                   image;
  seg_op_t                      fresh_op;
  seg_header_t                  head;
  seg_entry_t [ARRAY_ENTRIES-1:0] ent;
  seg_header_t                  settled_header;
  seg_entry_t [ARRAY_ENTRIES-1:0] settled_entries;
  logic                         settle_counted;
  logic       [           31:0] settle_cut_count;
  logic                         settle_allow_free;
  logic                         settle_created;
  logic                         settle_push;
  logic                         settle_extend;
  logic                         settle_publish;
  plan_seq_t                    settle_publish_plan;
  publish_t                     settle_publish_data;
  logic                         settle_free;
  logic                         settle_gap;
  logic                         settle_fin_end;
  logic                         hand_gap;
  logic                         data_answer;

  // formed again from the line as read, so only one copy of the array is registered
  assign fresh_op = s3_req.kind == REQ_COMMIT ? commit.op : s3_req.op;
  assign image = line_image(s3_read, fresh, fresh_op);

  // deletions
  logic delete_pass;
  logic first_pass;
  logic second_pending;
  logic delete_wait;

  logic pass_open;
  logic leafless_end;
  logic [1:0] pass_dying;
  /* verilator lint_off UNUSEDSIGNAL */
  drain_done_t done_report;
  /* verilator lint_on UNUSEDSIGNAL */

  assign delete_pass = s3_req.kind == REQ_OP && s3_req.op.op == SEG_DELETE;
  assign first_pass = !s3_req.peer;
  assign second_pending = !s3_req.peer && s3_req.op.op inside {SEG_FLUSH_ALL, SEG_DELETE} &&
      (s3_req.op.peer_seg_valid || s3_req.op.peer_open);
  assign pass_open = s3_req.peer ? s3_req.op.peer_open : s3_req.op.open;
  assign done_report = drain_done_t'(s3_req.op.detail);
  assign leafless_end = s3_req.kind == REQ_OP && s3_req.op.op == SEG_DRAIN_END &&
      done_report.leafless;

  // A deletion that finds the dying table full changes nothing and waits in a queue of its own,
  // so the drain ends that empty the table still get in behind it.
  assign delete_wait = delete_pass && first_pass && !dying_room &&
      ((on_line && !stale) || second_pending || pass_open);

  // what each request does before the drain rules are applied
  logic     write_line;
  logic     hand_over;
  logic     finish;
  logic     answer;
  logic     pop_out;
  logic     raise;
  event_t   raise_event;
  seg_res_t answer_res;
  logic     array_gone;
  seg_req_t again;
  logic     again_valid;
  logic     bounce;
  logic     fin_only;
  logic     stream_end_fin;
  logic     stream_end;
  logic     leafless_finish;

  cro_seg_apply #(
      .STORES(STORES)
  ) u_apply (
      .request          (s3_req),
      .line_header      (image.header),
      .line_entries     (image.entries),
      .commit           (commit),
      .ninth            (decision.ninth),
      .too_long         (decision.too_long),
      .publish_read     (publish_read),
      .rerun_req        (rerun_req),
      .pkt_stop         (pkt_stop),
      .in_order         (in_order),
      .cut              (cut),
      .stale            (stale),
      .on_line          (on_line),
      .delete_wait      (delete_wait),
      .second_pending   (second_pending),
      .pass_open        (pass_open),
      .done_end_of_stream(done_report.end_of_stream),
      .done_abort       (done_report.abort),
      .leafless_end     (leafless_end),
      .head             (head),
      .ent              (ent),
      .write_line       (write_line),
      .hand_over        (hand_over),
      .finish           (finish),
      .answer           (answer),
      .pop_out          (pop_out),
      .raise            (raise),
      .raise_event      (raise_event),
      .answer_res       (answer_res),
      .array_gone       (array_gone),
      .again            (again),
      .again_valid      (again_valid),
      .bounce           (bounce),
      .stream_end       (stream_end),
      .leafless_finish  (leafless_finish),
      .fin_only         (fin_only),
      .stream_end_fin   (stream_end_fin),
      .settle_counted   (settle_counted),
      .settle_cut_count (settle_cut_count),
      .settle_allow_free(settle_allow_free)
  );

  // A result that dispatch writes into the record can take over an owed gap marker. The answer
  // to a data operation may end its stream, because its stream end was counted at admission.
  assign hand_gap = answer && !stale && (s3_req.kind == REQ_COMMIT ||
      (s3_req.kind == REQ_OP && s3_req.op.seg_valid && s3_req.op.seg_ptr == s3_req.array &&
       !s3_req.peer && !leafless_end && s3_req.op.op != SEG_DELETE));
  assign data_answer = s3_valid && answer && !bounce && stores_payload(s3_req.op.op) &&
      (s3_req.kind == REQ_OP || s3_req.kind == REQ_COMMIT);

  cro_seg_settle u_settle (
      .header_in    (head),
      .entries_in   (ent),
      .counted      (settle_counted),
      .cut_count    (settle_cut_count),
      .allow_free   (settle_allow_free && !stale && on_line),
      .drain_stop   (seg_stop(image.entries[0])),
      .header       (settled_header),
      .entries      (settled_entries),
      .created      (settle_created),
      .push         (settle_push),
      .extend       (settle_extend),
      .publish_valid(settle_publish),
      .publish_plan (settle_publish_plan),
      .publish      (settle_publish_data),
      .hand_gap     (hand_gap),
      .end_allowed  (data_answer && !stale),
      .free_array   (settle_free),
      .gap_handed   (settle_gap),
      .fin_end      (settle_fin_end)
  );

  // Second passes wait here. Operations, and commits that may go round, are taken only while it
  // is empty, and then the three stages behind stage 0 and the request taken fill it at most.
  assign again_in = s3_valid && again_valid && !delete_wait;
  assign park_delete = s3_valid && delete_wait;
  always_comb begin
    again_in_req = again;
    if (!bounce) begin
      again_in_req.carry_seg_ptr   = s3_req.array;
      again_in_req.carry_seg_valid = on_line && !settle_free && !stale;
      again_in_req.carry_next_seq  = (stale || !on_line) ? s3_req.op.next_seq :
          settled_header.next_seq;
      again_in_req.carry_hold      = s3_req.op.op == SEG_DELETE && pass_dying != '0;
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic        again_in_ready;
  logic [2:0]  again_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH($bits(seg_req_t)),
      .DEPTH(4)
  ) u_again (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (again_in),
      .in_ready (again_in_ready),
      .in_data  (again_in_req),
      .out_valid(again_valid_q),
      .out_ready(again_ready),
      .out_data (again_req),
      .count    (again_count)
  );

  assign again_free = again_count == '0;

  // pushes owed to the ready lists
  // Retries and second passes keep what their first pass owed, so they never wait for the spill
  // queues. A deletion that waits for the dying table owes nothing until it is taken again. A pass
  // releases what it owed from stage 4, in the cycle its push enters the spill queue, which keeps
  // stage 3 off the count.
  logic       pushes_fresh;
  logic [1:0] pushes_done;
  logic [1:0] pushes_released;

  assign pushes_fresh = commit_ready || report_ready || count_ready || op_ready || parked_ready;
  assign pushes_done = !s3_valid ? 2'd0 :
      pushes(s3_req, commit) - (again_in ? pushes(again_in_req, commit) : 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_owed       <= '0;
      pushes_released <= '0;
    end else begin
      push_owed <= push_owed + 5'(pushes_fresh ? pushes(pick, commit) : 2'd0) -
          5'(pushes_released);
      pushes_released <= pushes_done;
    end
  end

  // Deletions that found the dying table full wait here, apart from the second passes, and go
  // round again only once the table has room, so every other request keeps flowing.
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic        parked_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  logic [2:0]  parked_count;

  cro_fifo #(
      .WIDTH($bits(seg_req_t)),
      .DEPTH(5)
  ) u_parked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (park_delete),
      .in_ready (parked_in_ready),
      .in_data  (again_in_req),
      .out_valid(parked_valid),
      .out_ready(parked_ready),
      .out_data (parked_req),
      .count    (parked_count)
  );

  // One waiting deletion leaves room for the deletions in stages 1 to 3 and the one taken. The
  // room stays up with one waiting, so it does not fall while dispatch offers a second deletion.
  assign parked_room = parked_count <= 3'd1;
  assign delete_room = data_room && parked_room;

  assign commit_done = s3_valid && s3_req.kind == REQ_COMMIT;

  // the drain of a pop, read from the array
  drain_t drain_next;

  always_comb begin
    drain_next               = '0;
    drain_next.flow_id       = head.flow_id;
    drain_next.dir           = head.dir;
    drain_next.seg_ptr       = s3_req.array;
    drain_next.leaf          = ent[0].head_leaf;
    drain_next.entry         = leaf_entry_index_t'(1);
    drain_next.start         = ent[0].start;
    drain_next.stop          = head.drain_published;
    drain_next.offset        = ent[0].start - head.isn - 1'b1;
    drain_next.cut_count     = head.drain_cut_count;
    drain_next.gap           = head.drain_gap;
    drain_next.gap_bytes     = head.drain_gap ? ent[0].start - image.header.delivered : '0;
    drain_next.end_of_stream = head.published_end_of_stream;
    drain_next.abort         = head.published_abort;
    drain_next.dying         = head.dying;
    drain_next.ctx_valid     = image.header.ctx_valid;
  end


  // a stream with nothing left to drain ends with a drain that has no leaf, whose segment
  // array field names its lane and whether it belongs to a deletion
  drain_t end_next;
  logic   end_lane_next;

  always_comb begin
    end_next               = '0;
    end_next.flow_id       = s3_req.op.flow_id;
    end_next.dir           = s3_req.peer ? !s3_req.op.dir : s3_req.op.dir;
    end_next.end_of_stream = settle_fin_end || stream_end_fin;
    end_next.abort         = !end_next.end_of_stream;
    end_next.dying         = s3_req.op.op == SEG_DELETE;
    if (on_line && !stale) begin
      end_lane_next      = head.lane;
      end_next.start     = head.delivered;
      end_next.offset    = head.delivered - head.isn - 1'b1;
      end_next.ctx_valid = image.header.ctx_valid;
    end else begin
      end_lane_next      = s3_req.peer ? s3_req.op.peer_lane : s3_req.op.lane;
      end_next.start     = s3_req.peer ? s3_req.op.peer_next_seq : s3_req.op.next_seq;
      end_next.offset    = end_next.start - (s3_req.peer ? s3_req.op.peer_isn : s3_req.op.isn) -
          1'b1;
      end_next.ctx_valid = s3_req.peer ? s3_req.op.peer_ctx_valid : s3_req.op.ctx_valid;
    end
    end_next.stop      = end_next.start;
    end_next.cut_count = s3_req.peer ? s3_req.op.peer_cut_count : s3_req.op.cut_count;
    end_next.seg_ptr   = SEG_PTR_W'({end_next.dying, end_lane_next});
  end

  // a pass that went round again still owes its stream ends
  assign ends_done = (s3_valid && s3_req.kind == REQ_OP &&
                      s3_req.op.op inside {SEG_FLUSH_ALL, SEG_DELETE} && !bounce) ?
      ((s3_req.peer || second_pending) ? 2'd1 : 2'd2) : {1'b0, data_answer};

  // line write, and the side effects registered for stage 4
  logic track_change;
  logic report_push;
  logic report_extend;
  logic own_dying;

  assign own_dying = on_line && !stale && !settle_free;

  // what a deletion pass leaves dying: its array, and a stream end without a leaf
  assign pass_dying = delete_pass && !delete_wait ? 2'(own_dying) + 2'(stream_end) : '0;

  // a report publishes appended bytes to a running drain
  assign report_extend = s3_req.kind == REQ_REPORT && publish_read.valid &&
      image.header.drain == DRAIN_RUNNING &&
      (head.drain_published != image.header.drain_published ||
       head.published_end_of_stream != image.header.published_end_of_stream ||
       head.published_abort != image.header.published_abort);
  assign publish_read_plan = s3_req.plan[PLAN_W-1:0];

  assign report_push = s3_req.kind == REQ_REPORT && head.drain == DRAIN_WAIT &&
      !head.drain_plan_valid && head.drain_counted;
  assign track_change = settled_header.blocks != image.header.blocks;

  assign ram_we    = s3_valid && !stale && on_line && (write_line || s3_install || settle_free);
  assign ram_waddr = s3_line;
  always_comb begin
    ram_wdata         = image;
    ram_wdata.header  = settled_header;
    ram_wdata.entries = settled_entries;
    if (settle_free) begin
      ram_wdata = '0;
    end
    if (report_push || (s3_req.kind == REQ_COUNT && head.drain == DRAIN_WAIT &&
                        !head.drain_plan_valid)) begin
      ram_wdata.header.drain = DRAIN_QUEUED;
    end
  end

  // tags, valid and dirty bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      line_dirty <= '0;
    end else if (s3_valid) begin
      if (s3_req.kind == REQ_FILL) begin
        line_valid[s3_line] <= 1'b1;
        line_dirty[s3_line] <= 1'b0;
      end else if (array_gone) begin
        line_valid[s3_line] <= 1'b0;
        line_dirty[s3_line] <= 1'b0;
      end else if (!stale && on_line && (write_line || s3_install || settle_free)) begin
        line_valid[s3_line] <= 1'b1;
        line_dirty[s3_line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && (s3_req.kind == REQ_FILL || (s3_install && s3_req.kind == REQ_COMMIT))) begin
      line_array[s3_line] <= s3_req.array;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid        <= 1'b0;
      build_valid      <= 1'b0;
      push_valid       <= 1'b0;
      drain_valid      <= 1'b0;
      end_valid        <= 1'b0;
      extend_valid     <= 1'b0;
      finish_valid     <= 1'b0;
      publish_valid    <= 1'b0;
      free_root_valid  <= 1'b0;
      free_array_valid <= 1'b0;
      dying_add        <= '0;
      dying_cancel     <= 1'b0;
      dying_release    <= 1'b0;
      track_valid      <= 1'b0;
      track_keyed      <= 1'b0;
      event_valid      <= 1'b0;
      pop_done         <= 1'b0;
      link_done        <= 1'b0;
      evicted_valid    <= 1'b0;
    end else begin
      pop_done         <= s3_valid && s3_req.kind == REQ_POP;
      link_done        <= s3_valid && (s3_req.kind == REQ_LINK || s3_req.kind == REQ_UNLINK);
      res_valid        <= s3_valid && answer;
      build_valid      <= s3_valid && hand_over;
      push_valid       <= s3_valid && !stale && (settle_push || report_push ||
          (s3_req.kind == REQ_COUNT && head.drain == DRAIN_WAIT && !head.drain_plan_valid));
      drain_valid      <= s3_valid && pop_out;
      end_valid        <= s3_valid && (stream_end || settle_fin_end);
      extend_valid     <= s3_valid && !stale && (settle_extend || report_extend);
      finish_valid     <= s3_valid && (finish || leafless_finish);
      publish_valid    <= s3_valid && !stale && settle_publish;
      free_root_valid  <= s3_valid && finish;
      free_array_valid <= s3_valid && settle_free;
      // A deletion with a second pass to come counts the peer in advance, so the handle cannot
      // come back between the passes. The second pass withdraws or adds to that count.
      if (!s3_valid || !delete_pass || delete_wait) begin
        dying_add    <= '0;
        dying_cancel <= 1'b0;
      end else if (first_pass) begin
        dying_add    <= pass_dying + 2'(second_pending);
        dying_cancel <= 1'b0;
      end else begin
        dying_add    <= pass_dying == 2'd2 ? 2'd1 : 2'd0;
        dying_cancel <= pass_dying == '0;
      end
      dying_release    <= s3_valid && ((settle_free && head.dying &&
          !(s3_req.kind == REQ_OP && s3_req.op.op == SEG_DELETE)) ||
          (leafless_end && done_report.seg_ptr[1]));
      track_valid      <= s3_valid && track_change && !array_gone && !stale &&
          s3_req.kind != REQ_FILL;
      // a store's report goes out with its answer, while dispatch still holds the key
      track_keyed      <= s3_valid && s3_req.kind == REQ_COMMIT && answer;
      event_valid      <= s3_valid && raise;
      evicted_valid    <= s3_valid && (array_gone || s3_replace);
    end
  end

  // results carry the direction's new state when the record names this array
  always_ff @(posedge clk) begin
    res          <= answer_res;
    res_datagram <= (s3_req.kind == REQ_COMMIT ? commit.op.op : s3_req.op.op) == SEG_DATAGRAM;
    if (s3_req.kind == REQ_COMMIT || (s3_req.kind == REQ_OP && s3_req.op.seg_valid &&
                                      s3_req.op.seg_ptr == s3_req.array && !s3_req.peer &&
                                      !leafless_end)) begin
      res.seg_ptr   <= s3_req.array;
      res.seg_valid <= !settle_free && !stale;
      res.next_seq  <= (stale && !stores_payload(s3_req.op.op)) ? s3_req.op.next_seq :
          settled_header.next_seq;
      res.fin_reached <= (!stale || stores_payload(s3_req.op.op)) &&
          settled_header.fin_valid &&
          !seq_lt(settled_header.next_seq, settled_header.fin_seq + seq_t'(1));
      res.stream_begun <= !stale && settled_header.drain != DRAIN_NONE;
    end
    if (s3_req.kind == REQ_OP && s3_req.peer) begin
      res.seg_ptr   <= s3_req.carry_seg_ptr;
      res.seg_valid <= s3_req.carry_seg_valid;
      res.next_seq  <= s3_req.carry_next_seq;
    end
    res.gap <= settle_gap;
    if (s3_req.kind == REQ_COMMIT && commit.new_array && commit.outcome != STORE_DONE) begin
      res.seg_valid   <= 1'b0;
      res.fin_reached <= settle_fin_end;
      res.gap         <= (commit.op.gap || settled_header.next_seq != commit.op.next_seq) &&
          !settled_header.ended;
    end
    if (fin_only) begin
      res.seg_ptr     <= s3_req.op.seg_ptr;
      res.seg_valid   <= 1'b0;
      res.next_seq    <= s3_req.op.seq + seq_t'(s3_req.op.fin);
      res.fin_reached <= s3_req.op.fin;
    end
    res.count_needed <= settle_created && !settle_counted;
    res.hold_handle <= s3_req.carry_hold || pass_dying != '0;
    res.event_valid <= answer_res.event_valid;
    res.event_data  <= raise_event;

    build.op        <= s3_req.kind == REQ_COMMIT ? commit.op : s3_req.op;
    build.array     <= s3_req.array;
    build.new_array <= !s3_req.op.seg_valid || stale;
    build.trim      <= s3_req.trim;
    build.decision  <= decision;
    build.header    <= image.header;
    build.entries   <= image.entries;

    push_lane  <= settled_header.lane;
    push_array <= s3_req.array;

    drain_lane            <= s3_req.lane;
    pop_done_lane         <= s3_req.lane;
    link_done_lane        <= s3_req.lane;
    link_done_next        <= image.header.ready_next;
    drain                 <= drain_next;

    extend_lane          <= settled_header.lane;
    extend_flow_id       <= settled_header.flow_id;
    extend_dir           <= settled_header.dir;
    extend_stop          <= settled_header.drain_published;
    extend_end_of_stream <= settled_header.published_end_of_stream;
    extend_abort         <= settled_header.published_abort;
    if (s3_req.kind == REQ_REPORT) begin
      extend_stop          <= head.drain_published;
      extend_end_of_stream <= head.published_end_of_stream;
      extend_abort         <= head.published_abort;
    end

    finish_lane    <= leafless_end ? done_report.seg_ptr[0] : head.lane;
    finish_flow_id <= leafless_end ? s3_req.op.flow_id : head.flow_id;
    finish_dir     <= leafless_end ? s3_req.op.dir : head.dir;
    end_lane       <= end_lane_next;
    end_drain      <= end_next;
    free_root      <= image.entries[0].root;
    free_array     <= s3_req.array;
    dying_flow_id  <= delete_pass ? s3_req.op.flow_id : head.flow_id;

    publish_plan <= settle_publish_plan;
    publish      <= settle_publish_data;

    track_flow_id <= settled_header.flow_id;
    track_dir     <= settled_header.dir;
    track_blocks  <= settled_header.blocks;
    track_tag     <= s3_req.op.tag;

    event_data    <= raise_event;
    evicted_image  <= s3_replace ? s3_read : image;
    evicted_array  <= s3_replace ? line_array[s3_line] : s3_req.array;
    evicted_dirty  <= line_dirty[s3_line];
    evicted_direct <= s3_replace;
  end

endmodule
