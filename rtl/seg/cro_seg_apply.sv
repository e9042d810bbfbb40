module cro_seg_apply
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter bit STORES = 1'b1
) (
    // the request in stage 2 and the line it reads
    input  seg_req_t                        request,
    input  seg_header_t                     line_header,
    input  seg_entry_t  [ARRAY_ENTRIES-1:0] line_entries,
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_commit_t                     commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            ninth,
    input  logic                            too_long,
    input  publish_t                        publish_read,
    input  seg_req_t                        rerun_req,
    input  seq_t                            pkt_stop,
    input  logic                            in_order,
    input  logic                            cut,
    input  logic                            stale,
    input  logic                            on_line,
    input  logic                            delete_wait,
    input  logic                            second_pending,
    input  logic                            pass_open,
    input  logic                            done_end_of_stream,
    input  logic                            done_abort,
    input  logic                            leafless_end,
    // the line before the drain rules, and what else the request does
    output seg_header_t                     head,
    output seg_entry_t  [ARRAY_ENTRIES-1:0] ent,
    output logic                            write_line,
    output logic                            hand_over,
    output logic                            finish,
    output logic                            answer,
    output logic                            pop_out,
    output logic                            raise,
    output event_t                          raise_event,
    output seg_res_t                        answer_res,
    output logic                            array_gone,
    output seg_req_t                        again,
    output logic                            again_valid,
    output logic                            bounce,
    output logic                            stream_end,
    output logic                            leafless_finish,
    output logic                            fin_only,
    output logic                            stream_end_fin,
    output logic                            settle_counted,
    output logic        [             31:0] settle_cut_count,
    output logic                            settle_allow_free
);

  logic matched;
  logic old_after_flush;
  logic held_after;

  function automatic seg_entry_t [ARRAY_ENTRIES-1:0] drop_head(
      seg_entry_t [ARRAY_ENTRIES-1:0] entries);
    seg_entry_t [ARRAY_ENTRIES-1:0] shifted;
    for (int k = 0; k < ARRAY_ENTRIES - 1; k++) begin
      shifted[k] = entries[k+1];
    end
    shifted[ARRAY_ENTRIES-1] = '0;
    return shifted;
  endfunction

  // flush: every segment is delivered, the in-order point moves past the last one
  function automatic seg_header_t flushed(seg_header_t header,
                                          seg_entry_t [ARRAY_ENTRIES-1:0] entries);
    seg_header_t result;
    seq_t last_stop;
    result    = header;
    last_stop = header.next_seq;
    for (int k = 0; k < ARRAY_ENTRIES; k++) begin
      if (SEG_COUNT_W'(unsigned'(k)) < header.count) begin
        last_stop = seg_stop(entries[k]);
      end
    end
    if (header.count != '0) begin
      result.flushing = 1'b1;
      if (!seq_lt(last_stop, header.next_seq)) begin
        result.next_seq = last_stop;
      end
    end
    return result;
  endfunction

  // refused bytes: in-order ones are skipped with their fin, out-of-order ones leave their hole
  function automatic seg_header_t refused(seg_header_t header, seq_t start, seq_t stop,
                                          logic fin);
    seg_header_t result;
    result = header;
    if (!seq_lt(header.next_seq, start) && seq_lt(header.next_seq, stop)) begin
      result.next_seq = stop;
      if (fin) begin
        result.fin_valid = 1'b1;
        result.fin_seq   = stop;
      end
    end
    return result;
  endfunction

  // bytes or a fin held after the end of the request's bytes
  always_comb begin
    held_after = line_header.fin_valid && seq_lt(pkt_stop, line_header.fin_seq);
    for (int k = 0; k < ARRAY_ENTRIES; k++) begin
      if (SEG_COUNT_W'(unsigned'(k)) < line_header.count &&
          seq_lt(pkt_stop, seg_stop(line_entries[k]))) begin
        held_after = 1'b1;
      end
    end
  end

  always_comb begin
    head                 = line_header;
    ent                  = line_entries;
    write_line           = 1'b0;
    hand_over            = 1'b0;
    finish               = 1'b0;
    answer               = 1'b0;
    pop_out              = 1'b0;
    raise                = 1'b0;
    raise_event          = '0;
    settle_counted       = 1'b1;
    settle_cut_count     = request.peer ? request.op.peer_cut_count : request.op.cut_count;
    settle_allow_free    = 1'b0;
    array_gone           = 1'b0;
    matched              = 1'b0;
    again                = request;
    again_valid          = 1'b0;
    old_after_flush      = 1'b0;
    bounce               = 1'b0;
    fin_only             = 1'b0;
    stream_end           = 1'b0;
    stream_end_fin       = 1'b0;
    leafless_finish      = 1'b0;

    answer_res           = '0;
    answer_res.tag       = request.op.tag;
    answer_res.seg_ptr   = request.op.seg_ptr;
    answer_res.seg_valid = request.op.seg_valid;
    answer_res.next_seq  = request.op.next_seq;
    answer_res.action    = ACTION_NONE;
    answer_res.reason    = REASON_NONE;

    raise_event.flow_id  = head.flow_id;
    raise_event.dir      = head.dir;
    raise_event.seq      = head.next_seq;

    case (request.kind)
      REQ_FILL: begin
        write_line = 1'b1;
      end

      REQ_EVICT: begin
        array_gone = 1'b1;
      end

      REQ_COMMIT: begin
        write_line    = !commit.new_array || commit.outcome == STORE_DONE;
        answer        = 1'b1;
        head.lane     = commit.op.lane;
        head.live     = 1'b1;
        head.building = 1'b0;
        case (commit.outcome)
          STORE_DONE: begin
            ent         = commit.entries;
            head.count  = commit.count;
            head.blocks = head.blocks + (BLOCK_PTR_W + 1)'(commit.blocks) -
                (BLOCK_PTR_W + 1)'(commit.dropped);
            if (commit.plan_valid) begin
              head.last_plan_valid = 1'b1;
              head.last_plan       = commit.plan_seq;
            end
            if (commit.op.fin) begin
              head.fin_valid = 1'b1;
              head.fin_seq   = commit.op.seq + seq_t'(commit.op.length);
            end
            answer_res.action = ACTION_STORE;
            answer_res.plan   = commit.plan;
            if (commit.op.op == SEG_DATA && commit.op.seq == head.next_seq &&
                commit.op.port != commit.op.lane) begin
              answer_res.reason = REASON_OTHER_LANE;
            end
          end
          // A segment at the in-order point that is full keeps its entry, and the bytes go round
          // again to start a new segment behind it. No flush would make room at that point.
          STORE_FLUSHED: if (commit.close_point) begin
            answer      = 1'b0;
            again_valid = 1'b1;
            again       = rerun_req;
            again.close = 1'b1;
          end else begin
            head = flushed(head, ent);
            old_after_flush = !seq_lt(head.next_seq, commit.op.seq + seq_t'(commit.op.length));
            if (head.next_seq != line_header.next_seq) begin
              raise              = 1'b1;
              raise_event.kind   = EVENT_QUOTA_FLUSH;
              raise_event.detail = {1'b0, commit.root_full, head.blocks};
            end

            // The flushed segments no longer count against the quota, so a packet that ends after
            // the new in-order point is decided again from the start, without its bytes before
            // that point.
            if (head.next_seq != line_header.next_seq && !old_after_flush) begin
              answer      = 1'b0;
              again_valid = 1'b1;
              again       = rerun_req;
              if (seq_lt(commit.op.seq, head.next_seq)) begin
                again.op.seq    = head.next_seq;
                again.op.length = commit.op.length - frame_len_t'(head.next_seq - commit.op.seq);
                again.trim      = commit.trim + frame_len_t'(head.next_seq - commit.op.seq);
              end
            end else begin
              head = refused(head, commit.op.seq, commit.op.seq + seq_t'(commit.op.length),
                             commit.op.fin);
              answer_res.reason = old_after_flush ? REASON_OLD_DATA : REASON_NO_BUFFER;
            end
          end
          STORE_REFUSED: begin
            head = refused(head, commit.op.seq, commit.op.seq + seq_t'(commit.op.length),
                           commit.op.fin);
            answer_res.reason = REASON_NO_BUFFER;
          end
          default: begin
          end
        endcase
        settle_allow_free = write_line;
      end

      REQ_REPORT: begin
        write_line = 1'b1;
        if (head.last_plan_valid && head.last_plan == request.plan) begin
          head.last_plan_valid = 1'b0;
        end
        if (publish_read.valid && head.drain != DRAIN_NONE && !seq_lt(
                publish_read.stop, head.drain_published
            )) begin
          head.drain_published         = publish_read.stop;
          head.published_end_of_stream = publish_read.end_of_stream;
          head.published_abort         = publish_read.abort_stream;
        end
        if (head.drain == DRAIN_WAIT && head.drain_plan_valid && head.drain_plan == request.plan)
        begin
          head.drain_plan_valid = 1'b0;
        end
        settle_allow_free = 1'b1;
      end

      REQ_COUNT: begin
        write_line = 1'b1;
        if (head.drain == DRAIN_WAIT && !head.drain_counted) begin
          head.drain_counted   = 1'b1;
          head.drain_cut_count = request.cut_count;
        end
      end

      REQ_LINK: begin
        write_line      = 1'b1;
        head.ready_next = request.carry_seg_ptr;
      end

      REQ_UNLINK: begin
      end

      REQ_POP: begin
        write_line = 1'b1;
        if (head.drain == DRAIN_QUEUED) begin
          head.drain     = DRAIN_RUNNING;
          head.ctx_valid = 1'b1;
          head.delivered = seg_stop(ent[0]);
          pop_out        = 1'b1;
        end
      end

      REQ_OP: begin
        answer = 1'b1;
        bounce = (!stale && line_header.building && !stores_payload(request.op.op)) || delete_wait;
        case (bounce ? SEG_NONE : request.op.op)
          SEG_DATA, SEG_DATAGRAM: begin
            // without a store engine nothing is stored, as before cro_seg existed
            if (!STORES) begin
              answer_res.reason = request.op.op == SEG_DATA && in_order &&
                  request.op.port != request.op.lane ?
                  REASON_OTHER_LANE : REASON_NO_BUFFER;
            end else if ((!request.op.seg_valid || stale) && request.op.length == '0 &&
                         request.op.seq == request.op.next_seq) begin
              // A fin without payload at the record's in-order point needs no array. On the
              // other port it must not pass the lane's packets, so a stream end on the lane
              // carries it, as it does a datagram's fin, which no frame carries.
              fin_only = 1'b1;
              if (request.op.op == SEG_DATAGRAM) begin
                stream_end     = request.op.fin;
                stream_end_fin = request.op.fin;
              end else if (request.op.port == request.op.lane) begin
                answer_res.action        = request.op.fin ? ACTION_CUT : ACTION_NONE;
                answer_res.end_of_stream = request.op.fin;
              end else begin
                stream_end        = request.op.fin;
                stream_end_fin    = request.op.fin;
                answer_res.reason = REASON_OTHER_LANE;
              end
            end else if (!request.op.seg_valid || (stale && !cut)) begin
              hand_over = 1'b1;
              answer    = 1'b0;
            end else if (!stale && ((line_header.fin_valid &&
                                     seq_lt(line_header.fin_seq, pkt_stop)) ||
                                    (request.op.fin && held_after))) begin
              // Payload at or after a held fin, or a later fin, lies outside the stream. So does a
              // fin below held bytes, which would end the stream without them.
              answer_res.reason      = REASON_OUT_OF_WINDOW;
              answer_res.event_valid = 1'b1;
              raise_event.kind       = EVENT_OUT_OF_WINDOW;
              raise_event.seq        = request.op.seq;
              raise_event.detail     = 26'(request.op.length);
            end else if (!stale && request.op.length != '0 && !seq_lt(
                    line_header.next_seq, pkt_stop
                )) begin
              // cro_tcpst trims old bytes, so only a record behind the array gets here
              answer_res.reason = REASON_OLD_DATA;
            end else if (request.op.length == '0) begin
              // a fin without payload is held at its position
              write_line = 1'b1;
              if (request.op.fin) begin
                head.fin_valid = 1'b1;
                head.fin_seq   = request.op.seq;
                if (in_order && head.drain == DRAIN_NONE && head.count == '0 &&
                    (request.op.op == SEG_DATAGRAM || request.op.port == request.op.lane)) begin
                  head.ended = 1'b1;
                  if (request.op.op == SEG_DATAGRAM) begin
                    stream_end     = 1'b1;
                    stream_end_fin = 1'b1;
                  end else begin
                    answer_res.end_of_stream = 1'b1;
                    answer_res.action        = ACTION_CUT;
                  end
                end
              end
              if (in_order && request.op.port != request.op.lane &&
                  request.op.op != SEG_DATAGRAM) begin
                answer_res.reason = REASON_OTHER_LANE;
              end
              settle_allow_free = 1'b1;
            end else if (cut) begin
              write_line     = 1'b1;
              // an array made for a fin held before any payload still has lane 0
              head.lane      = request.op.lane;
              head.next_seq  = pkt_stop;
              head.delivered = pkt_stop;
              // the notice ends the stream at a fin of its own or one held where it ends
              if (request.op.fin || (head.fin_valid && head.fin_seq == pkt_stop)) begin
                head.fin_valid           = 1'b1;
                head.fin_seq             = pkt_stop;
                head.ended               = 1'b1;
                answer_res.end_of_stream = 1'b1;
              end
              answer_res.action = ACTION_CUT;
              head.ctx_valid    = 1'b1;
              settle_counted    = 1'b0;
              settle_allow_free = 1'b1;
            end else if (ninth || too_long) begin
              // a ninth hole is raised with the result, which dispatch names after the packet
              write_line             = 1'b1;
              head                   = refused(head, request.op.seq, pkt_stop, request.op.fin);
              answer_res.reason      = REASON_NO_BUFFER;
              answer_res.event_valid = ninth;
              raise_event.kind       = EVENT_NINTH_HOLE;
              raise_event.seq        = request.op.seq - seq_t'(request.trim);
              raise_event.detail     = 26'(request.op.length + request.trim);
              settle_allow_free      = 1'b1;
            end else begin
              hand_over     = 1'b1;
              answer        = 1'b0;
              write_line    = 1'b1;
              head.building = 1'b1;
            end
          end

          SEG_FLUSH, SEG_FLUSH_ALL, SEG_DELETE: begin
            write_line = !stale;
            head = stale ? line_header : flushed(head, ent);
            if (request.op.op != SEG_FLUSH) begin
              head.aborting = 1'b1;
            end
            if (request.op.op == SEG_DELETE) begin
              head.dying = 1'b1;
            end
            if (request.op.op != SEG_FLUSH) begin
              if (on_line && !stale) begin
                // only a stream that began has an end to send
                if (head.count == '0 && head.drain == DRAIN_NONE && !head.ended) begin
                  stream_end = pass_open;
                  head.ended = 1'b1;
                end
              end else begin
                stream_end = pass_open;
              end
            end
            // dispatch raises the pressure flush event with the blocks found here
            if (request.op.op == SEG_FLUSH && !stale) begin
              raise_event.kind   = EVENT_PRESSURE_FLUSH;
              raise_event.detail = 26'(head.blocks);
            end
            settle_allow_free = !stale;

            // the peer direction is handled on a second pass
            if (second_pending) begin
              again_valid = 1'b1;
              answer      = 1'b0;
              again.peer  = 1'b1;
              again.array = request.op.peer_seg_ptr;
            end
          end

          SEG_DRAIN_END: begin
            write_line = !stale;
            // a report from before an extension that only changed the flags is not the end
            matched = !stale && !leafless_end && head.drain == DRAIN_RUNNING &&
                request.op.seq == seg_stop(ent[0]) && head.drain_published == seg_stop(ent[0]) &&
                done_end_of_stream == head.published_end_of_stream &&
                done_abort == head.published_abort;
            leafless_finish = leafless_end;
            // A drain-done report carries no record fields, so its cut_count may be that of the
            // other lane. The next drain keeps the finished one's count instead, which is exact
            // because no packet of the direction is cut through while it has a drain.
            settle_cut_count = head.drain_cut_count;
            if (matched) begin
              finish      = 1'b1;
              head.blocks = head.blocks - (BLOCK_PTR_W + 1)'(ent[0].blocks);
              head.ended  = head.ended || head.published_end_of_stream || head.published_abort;
              head.drain  = DRAIN_NONE;
              head.count  = head.count - 1'b1;
              ent         = drop_head(ent);
              // the next drain decides its own gap
              head.drain_gap = 1'b0;
              if (head.count == '0) begin
                head.flushing = 1'b0;
              end
            end
            settle_allow_free = !stale;
          end

          SEG_NONE: begin
            if (bounce) begin
              answer      = 1'b0;
              again_valid = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end

      default: begin
      end
    endcase
  end

endmodule
