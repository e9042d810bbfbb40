module cro_seg_update_proof
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_order_pkg::*;
#(
    parameter int SEGMENTS = 4,
    parameter int SEQ_BITS = 8
) (
    input seg_req_t                        request,
    input seg_header_t                     line_header,
    input seg_entry_t  [ARRAY_ENTRIES-1:0] line_entries,
    input seg_commit_t                     commit,
    input logic                            ninth,
    input logic                            too_long,
    input publish_t                        publish_read,
    input seg_req_t                        rerun_req,
    input seq_t                            pkt_stop,
    input logic                            in_order,
    input logic                            cut,
    input logic                            stale,
    input logic                            on_line,
    input logic                            delete_wait,
    input logic                            second_pending,
    input logic                            pass_open,
    input logic                            done_end_of_stream,
    input logic                            done_abort,
    input logic                            leafless_end,
    input logic                            hand_gap,
    input logic                            end_allowed
);

  localparam int ENTRIES = SEGMENTS + 1;

  // stage 3 of the array pipe as cro_seg_front wires it, every other input free
  seg_header_t                     head;
  seg_entry_t  [ARRAY_ENTRIES-1:0] ent;
  logic                            write_line;
  logic                            finish;
  logic                            settle_counted;
  logic        [             31:0] settle_cut_count;
  logic                            settle_allow_free;
  seg_header_t                     settled_header;
  seg_entry_t  [ARRAY_ENTRIES-1:0] settled_entries;
  logic                            settle_free;

  /* verilator lint_off PINCONNECTEMPTY */
  cro_seg_apply u_apply (
      .request           (request),
      .line_header       (line_header),
      .line_entries      (line_entries),
      .commit            (commit),
      .ninth             (ninth),
      .too_long          (too_long),
      .publish_read      (publish_read),
      .rerun_req         (rerun_req),
      .pkt_stop          (pkt_stop),
      .in_order          (in_order),
      .cut               (cut),
      .stale             (stale),
      .on_line           (on_line),
      .delete_wait       (delete_wait),
      .second_pending    (second_pending),
      .pass_open         (pass_open),
      .done_end_of_stream(done_end_of_stream),
      .done_abort        (done_abort),
      .leafless_end      (leafless_end),
      .head              (head),
      .ent               (ent),
      .write_line        (write_line),
      .hand_over         (),
      .finish            (finish),
      .answer            (),
      .pop_out           (),
      .raise             (),
      .raise_event       (),
      .answer_res        (),
      .array_gone        (),
      .again             (),
      .again_valid       (),
      .bounce            (),
      .stream_end        (),
      .stream_end_fin    (),
      .leafless_finish   (),
      .fin_only          (),
      .settle_counted    (settle_counted),
      .settle_cut_count  (settle_cut_count),
      .settle_allow_free (settle_allow_free)
  );

  cro_seg_settle u_settle (
      .header_in    (head),
      .entries_in   (ent),
      .counted      (settle_counted),
      .cut_count    (settle_cut_count),
      .allow_free   (settle_allow_free && !stale && on_line),
      .drain_stop   (seg_stop(line_entries[0])),
      .hand_gap     (hand_gap),
      .end_allowed  (end_allowed),
      .header       (settled_header),
      .entries      (settled_entries),
      .created      (),
      .push         (),
      .extend       (),
      .publish_valid(),
      .publish_plan (),
      .publish      (),
      .free_array   (settle_free),
      .gap_handed   (),
      .fin_end      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the line as every earlier write left it, a drain only behind a head segment
  function automatic logic line_ok(seg_header_t header, seg_entries_t entries);
    return ordered_at(entries, header.count, ENTRIES, SEQ_BITS, header.next_seq) && owned_once(
        entries, header.count, ENTRIES) && (header.drain == DRAIN_NONE || header.count != '0);
  endfunction

  // A commit carries what build_order and build_owned check, and the builder keeps the
  // head segment of a direction that has one.
  logic commit_ok;

  assign commit_ok = request.kind != REQ_COMMIT || commit.outcome != STORE_DONE || (ordered_at(
      commit.entries, commit.count, ENTRIES, SEQ_BITS, line_header.next_seq
  ) && owned_once(
      commit.entries, commit.count, ENTRIES
  ) && (line_header.count == '0 || commit.count != '0));

  always_comb begin
    m_line : assume (line_ok(line_header, line_entries));
    m_commit : assume (commit_ok);
  end

  // what stage 3 writes to the line, a returned array as zeros
  logic written;

  assign written = !stale && on_line && !settle_free;

  // The in-order point is free here and may wrap the low bits, so adjacent segments are judged
  // against the point the request found. No request moves it back.
  always_comb begin
    a_line_ordered :
    assert (!written || ordered_at(settled_entries, settled_header.count, ENTRIES, SEQ_BITS,
                                   line_header.next_seq));
    a_line_owned : assert (!written || owned_once(settled_entries, settled_header.count, ENTRIES));
    a_drain_head :
    assert (!written || settled_header.drain == DRAIN_NONE || settled_header.count != '0);
    a_finish_unnamed :
    assert (!written || !finish || !names_node(
        settled_entries, settled_header.count, ENTRIES, line_entries[0].root
    ));
  end

endmodule
