module cro_seg_order_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_order_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES,
    parameter int SEQ_BITS = SEQ_W
) (
    input logic                          clk,
    input logic                          rst_n,
    // plan builder
    input logic                          build_idle,
    input logic                          build_ready,
    input logic        [SEG_COUNT_W-1:0] build_count,
    input seq_t                          build_next_seq,
    input logic                          commit_valid,
    input seg_commit_t                   commit,
    input logic                          root_free_valid,
    input logic                          root_free_ready,
    input node_ptr_t                     root_free_node,
    // line writes of the array pipe
    input logic                          line_write,
    input seg_array_t                    line,
    input logic                          line_finish,
    input node_ptr_t                     finish_root,
    // the builder's copy of the array against the line
    input logic                          hand_over,
    input logic                          commit_pass,
    input seg_array_t                    line_read,
    input seg_op_t                       pass_op,
    input seg_entry_t [ARRAY_ENTRIES-1:0] copy_entries
);

  localparam int ENTRIES = SEGMENTS + 1;
  localparam int FREES = 2 * SEGMENTS;

  logic stored;

  assign stored = commit_valid && commit.outcome == STORE_DONE;

  // nodes a merge returns while the builder holds its operation
  node_ptr_t [FREES-1:0] freed;
  logic      [FREES-1:0] freed_valid;
  logic                  freed_named;

  always_ff @(posedge clk) begin
    if (!rst_n || (build_idle && build_ready)) begin
      freed_valid <= '0;
    end else if (root_free_valid && root_free_ready) begin
      freed_valid <= {freed_valid[FREES-2:0], 1'b1};
      freed       <= {freed[FREES-2:0], root_free_node};
    end
  end

  always_comb begin
    freed_named = 1'b0;
    for (int f = 0; f < FREES; f++) begin
      freed_named |= freed_valid[f] && names_node(commit.entries, commit.count, ENTRIES, freed[f]);
    end
  end

  // a commit leaves the segments in order, each node and block with one segment
  a_commit_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> ordered_at(
      commit.entries, commit.count, ENTRIES, SEQ_BITS, build_next_seq
  ));
  a_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> owned_once(
      commit.entries, commit.count, ENTRIES
  ));
  a_commit_freed :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> !freed_named);
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored && build_count != '0 |-> commit.count != '0);

  // so does every line the array pipe writes
  a_line_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> ordered_at(
      line.entries, line.header.count, ENTRIES, SEQ_BITS, line.header.next_seq
  ));
  a_line_owned :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> owned_once(
      line.entries, line.header.count, ENTRIES
  ));
  a_line_drain_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_write |-> line.header.drain == DRAIN_NONE || line.header.count != '0);
  // The builder keeps the entries it was handed and the commit writes them back, so they must
  // still be the line's when the commit arrives. Only the settle step of a pass sets draining,
  // and it did so on the line's last write, before the hand-over read it.
  a_handover_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_over && line_write |-> line.entries == line_read.entries);
  a_commit_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pass |-> line_read.entries == copy_entries);

  // closest case: an in-order store handed over while a segment waits for the in-order point
  c_handover_head_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      hand_over && line_write && line_read.header.count != '0 &&
      line_read.header.drain == DRAIN_NONE && pass_op.seq == line_read.header.next_seq);
  c_commit_draining_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_pass && line_read.header.drain != DRAIN_NONE && copy_entries[0].draining);

  a_finish_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n) line_write && line_finish |-> !names_node(
      line.entries, line.header.count, ENTRIES, finish_root
  ));

endmodule

bind cro_seg_ctrl cro_seg_order_chk #(
    .SEGMENTS(SEGMENTS),
    .SEQ_BITS(SEQ_BITS)
) u_cro_seg_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .build_idle     (u_back.g_idle),
    .build_ready    (u_back.r_done),
    .build_count    (u_back.g.header.count),
    .build_next_seq (u_back.g.header.next_seq),
    .commit_valid   (commit_valid),
    .commit         (commit),
    .root_free_valid(root_free_valid),
    .root_free_ready(root_free_ready),
    .root_free_node (root_free_node),
    .line_write     (u_front.ram_we),
    .line           (u_front.ram_wdata),
    .line_finish    (u_front.s3_valid && u_front.finish),
    .finish_root    (u_front.image.entries[0].root),
    .hand_over      (u_front.s3_valid && u_front.hand_over),
    .commit_pass    (u_front.s3_valid && u_front.s3_req.kind == REQ_COMMIT &&
                     u_front.commit.outcome == STORE_DONE && !u_front.commit.new_array &&
                     u_front.commit.op.length != '0),
    .line_read      (u_front.image),
    .pass_op        (u_front.s3_req.op),
    .copy_entries   (u_back.g.entries)
);
