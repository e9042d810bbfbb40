module cro_frag_tags_chk
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input tag_op_e                      cmd_op,
    input desc_index_t                  cmd_desc,
    input logic                         rsp_valid,
    input logic                         rsp_found,
    input desc_index_t                  rsp_desc,
    input logic        [DESC_INDEX_W:0] open_count,
    input logic        [DESC_INDEX_W:0] bump,
    input logic        [DESC_INDEX_W:0] stack_count
);

  tag_op_e op;
  logic waiting;
  logic [DESCRIPTORS-1:0] held;
  logic [DESC_INDEX_W:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      held <= '0;
      held_count <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        waiting <= 1'b1;
        op <= cmd_op;
      end else if (rsp_valid) begin
        waiting <= 1'b0;
      end
      if (rsp_valid && op == TAG_INSERT && rsp_found) begin
        held[rsp_desc] <= 1'b1;
        held_count <= held_count + 1'b1;
      end
      if (cmd_valid && cmd_ready && cmd_op == TAG_REMOVE) begin
        held[cmd_desc] <= 1'b0;
        held_count <= held_count - 1'b1;
      end
    end
  end

  // one command at a time, each answered once
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !(cmd_valid && cmd_ready));
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> waiting);

  // the free list never hands out an index that is held, and only held indices come back
  a_fresh_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && op == TAG_INSERT && rsp_found |-> !held[rsp_desc]);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && cmd_op == TAG_REMOVE |-> held[cmd_desc]);
  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting |-> open_count == held_count);
  a_list_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      bump <= (DESC_INDEX_W + 1)'(DESCRIPTORS) && stack_count <= bump);

endmodule

bind cro_frag_tags cro_frag_tags_chk u_cro_frag_tags_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd_op     (cmd_op),
    .cmd_desc   (cmd_desc),
    .rsp_valid  (rsp_valid),
    .rsp_found  (rsp_found),
    .rsp_desc   (rsp_desc),
    .open_count (open_count),
    .bump       (bump),
    .stack_count(stack_count)
);
