module cro_seg_settle
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  seg_header_t                  header_in,
    input  seg_entry_t  [ARRAY_ENTRIES-1:0] entries_in,
    input  logic                         counted,
    input  logic        [          31:0] cut_count,
    input  logic                         allow_free,
    input  seq_t                         drain_stop,
    input  logic                         hand_gap,
    input  logic                         end_allowed,
    output seg_header_t                  header,
    output seg_entry_t  [ARRAY_ENTRIES-1:0] entries,
    output logic                         created,
    output logic                         push,
    output logic                         extend,
    output logic                         publish_valid,
    output plan_seq_t                    publish_plan,
    output publish_t                     publish,
    output logic                         free_array,
    output logic                         gap_handed,
    output logic                         fin_end
);

  logic head_present;
  logic head_reached;
  logic head_eos;
  logic head_abort;
  logic grown;
  logic fin_passed;
  logic owes_gap;
  seq_t head_stop;

  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  assign head_present = header_in.count != '0;
  assign head_stop = seg_stop(entries_in[0]);
  assign head_reached = head_present && !seq_before(header_in.next_seq, entries_in[0].start);
  // Refused in-order bytes can carry the point past a fin that no segment reaches, and the last
  // segment then ends the stream.
  assign fin_passed = header_in.fin_valid && !seq_before(header_in.next_seq, header_in.fin_seq) &&
      seq_before(head_stop, header_in.fin_seq) && header_in.count == SEG_COUNT_W'(1'b1);
  assign head_eos = header_in.fin_valid && (head_stop == header_in.fin_seq || fin_passed);
  // a stream that ends at its held fin ends with end_of_stream, not abort
  assign head_abort = header_in.aborting && header_in.count == SEG_COUNT_W'(1'b1) && !head_eos;
  assign grown = head_stop != drain_stop ||
      head_eos != header_in.drain_end_of_stream || head_abort != header_in.drain_abort;

  always_comb begin
    header        = header_in;
    entries       = entries_in;
    created       = 1'b0;
    push          = 1'b0;
    extend        = 1'b0;
    publish_valid = 1'b0;
    publish_plan  = header_in.last_plan;
    publish       = '0;

    // the in-order point follows the segment that reaches it (the last flushed one while a flush
    // drains), and counts a FIN it reaches
    for (int k = 0; k < ARRAY_ENTRIES; k++) begin
      if (SEG_COUNT_W'(unsigned'(k)) < header_in.count &&
          !seq_before(header_in.next_seq, entries_in[k].start) &&
          seq_before(header_in.next_seq, seg_stop(entries_in[k]))) begin
        header.next_seq = seg_stop(entries_in[k]);
      end
    end
    if (header.fin_valid && header.next_seq == header.fin_seq) begin
      header.next_seq = header.fin_seq + 1'b1;
    end

    // a new drain for the head segment
    // flushed segments all start before the in-order point the flush set, new holes after it
    if (header_in.drain == DRAIN_NONE && head_present && head_reached) begin
      created                        = 1'b1;
      entries[0].draining            = 1'b1;
      // with no drain, drain_gap is a marker owed by the record whose length is not known
      header.drain_gap               = entries_in[0].start != header_in.delivered ||
          header_in.drain_gap;
      header.drain_end_of_stream     = head_eos;
      header.drain_abort             = head_abort;
      header.drain_counted           = counted;
      header.drain_cut_count         = cut_count;
      header.drain_plan_valid        = header_in.last_plan_valid;
      header.drain_plan              = header_in.last_plan;
      header.drain_published         = head_stop;
      header.published_end_of_stream = head_eos;
      header.published_abort         = head_abort;
      if (header_in.last_plan_valid) begin
        publish_valid = 1'b1;
        publish       = '{valid: 1'b1, stop: head_stop, end_of_stream: head_eos,
                          abort_stream: head_abort};
      end
      if (header_in.last_plan_valid || !counted) begin
        header.drain = DRAIN_WAIT;
      end else begin
        header.drain = DRAIN_QUEUED;
        push         = 1'b1;
      end

    // bytes appended to the draining segment, published once their plan is issued
    end else if (header_in.drain != DRAIN_NONE && head_present && entries_in[0].draining &&
                 grown) begin
      if (header_in.drain == DRAIN_RUNNING) begin
        header.delivered = head_stop;
      end
      header.drain_end_of_stream = head_eos;
      header.drain_abort         = head_abort;
      if (header_in.last_plan_valid) begin
        publish_valid = 1'b1;
        publish       = '{valid: 1'b1, stop: head_stop, end_of_stream: head_eos,
                          abort_stream: head_abort};
      end else begin
        header.drain_published         = head_stop;
        header.published_end_of_stream = head_eos;
        header.published_abort         = head_abort;
        extend                         = header_in.drain == DRAIN_RUNNING;
      end
    end

    // a flush ends with the drain of its last segment
    if (header.drain == DRAIN_NONE && !(head_present && head_reached)) begin
      header.flushing = 1'b0;
    end

    // a fin reached with nothing left to drain ends the stream on its own
    fin_end = end_allowed && !head_present && header.drain == DRAIN_NONE && header.fin_valid &&
        !header.ended && header.next_seq == header.fin_seq + 1'b1;
    if (fin_end) begin
      header.ended = 1'b1;
    end

    // An empty array is returned once nothing is owed. A gap marker alone is handed to the
    // record by a result that dispatch writes, and a dying or ended stream owes nothing.
    owes_gap = header.drain_gap || (header.delivered != header.next_seq &&
        !(header.fin_valid && header.delivered == header.fin_seq &&
          header.next_seq == header.fin_seq + 1'b1));
    free_array = allow_free && header.live && !head_present && header.drain == DRAIN_NONE &&
        !header.last_plan_valid && (header.dying || header.ended ||
        ((!owes_gap || hand_gap) && !header.fin_valid));
    gap_handed = free_array && owes_gap && !header.dying && !header.ended;
  end

endmodule
