module cro_seg_front_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       ram_we,
    input seg_array_t ram_wdata,
    input logic       s3_valid,
    input seg_req_t   s3_req,
    input logic       answer,
    input logic       hand_over,
    input logic       pop_out,
    input seg_array_t image,
    input logic       res_valid,
    input logic       build_valid,
    input logic       end_valid,
    input drain_t     end_drain,
    input logic [5:0] ends_owed,
    input logic [1:0] ends_done,
    input logic [4:0] push_owed,
    input logic [1:0] pushes_released,
    input logic       push_valid,
    input logic       end_room,
    input logic       data_room,
    input logic       op_ready,
    input logic       park_delete,
    input logic [2:0] parked_count,
    input logic       again_in,
    input logic       again_in_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  // Every written array is sorted and disjoint, and no segment is empty. Neighbours are
  // non-adjacent, except that a segment may start where a closed one ends if it starts at or
  // before the in-order point.
  logic ordered;

  always_comb begin
    ordered = ram_wdata.header.count <= SEG_COUNT_W'(unsigned'(SEGMENTS + 1));
    for (int k = 0; k <= SEGMENTS; k++) begin
      if (SEG_COUNT_W'(unsigned'(k)) < ram_wdata.header.count) begin
        if (ram_wdata.entries[k].length == '0) begin
          ordered = 1'b0;
        end
        if (k < SEGMENTS && SEG_COUNT_W'(unsigned'(k + 1)) < ram_wdata.header.count &&
            !seq_lt(seg_stop(ram_wdata.entries[k]), ram_wdata.entries[k+1].start) &&
            !(seg_stop(ram_wdata.entries[k]) == ram_wdata.entries[k+1].start &&
              !seq_lt(ram_wdata.header.next_seq, ram_wdata.entries[k+1].start))) begin
          ordered = 1'b0;
        end
      end
    end
  end

  a_array_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ordered);

  // only the head segment drains, and a direction has one drain
  a_draining_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.count > 1 |-> !ram_wdata.entries[1].draining);
  a_drain_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.drain == DRAIN_NONE |->
      ram_wdata.header.count == '0 || !ram_wdata.entries[0].draining);

  // a pop takes a queued drain only
  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && pop_out |-> s3_req.kind == REQ_POP && image.header.drain == DRAIN_QUEUED);

  // an operation either answers or goes to the plan builder, never both
  a_answer_or_build :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !(answer && hand_over));
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(res_valid && build_valid));

  // a stream end reads nothing and ends its stream with abort, or at a fin skipped with its bytes
  a_stream_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> end_drain.entry == '0 && end_drain.start == end_drain.stop &&
      end_drain.abort != end_drain.end_of_stream);

  // every stream end is counted at admission, and only deletions wait for the dying table
  a_ends_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 6'(ends_done) <= ends_owed);
  // every push to a ready list was counted at admission, so its spill queue has room for it
  a_pushes_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(pushes_released) <= push_owed);
  a_push_owed :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> pushes_released != '0);

  a_parked_deletion :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_delete |-> s3_req.kind == REQ_OP && s3_req.op.op == SEG_DELETE && parked_count < 3'd5);

  // the second-pass queue is written without a look at its ready
  a_again_room :
  assert property (@(posedge clk) disable iff (!rst_n) again_in |-> again_in_ready);

  // room shown for a data operation lasts until an operation is taken
  a_data_room_take :
  assert property (@(posedge clk) disable iff (!rst_n) data_room |-> end_room);
  a_data_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) data_room && !op_ready |=> data_room);

endmodule

bind cro_seg_front cro_seg_front_chk #(
    .SEGMENTS(SEGMENTS)
) u_cro_seg_front_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ram_we        (ram_we),
    .ram_wdata     (ram_wdata),
    .s3_valid      (s3_valid),
    .s3_req        (s3_req),
    .answer        (answer),
    .hand_over     (hand_over),
    .pop_out       (pop_out),
    .image         (image),
    .res_valid     (res_valid),
    .build_valid   (build_valid),
    .end_valid     (end_valid),
    .end_drain     (end_drain),
    .ends_owed     (ends_owed),
    .ends_done     (ends_done),
    .push_owed     (push_owed),
    .pushes_released(pushes_released),
    .push_valid    (push_valid),
    .end_room      (end_room),
    .data_room     (data_room),
    .op_ready      (op_ready),
    .park_delete   (park_delete),
    .parked_count  (parked_count),
    .again_in      (again_in),
    .again_in_ready(again_in_ready)
);
