module cro_emit_leaf_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input leaf_state_e [LEAF_BUFFERS-1:0]      buf_state,
    input logic        [LEAF_BUFFERS-1:0]      buf_orphan,
    input drain_slot_t [LEAF_BUFFERS-1:0]      buf_slot,
    input logic        [ DRAIN_SLOTS-1:0][1:0] queue_count,
    input leaf_index_t [ DRAIN_SLOTS-1:0][2:0] queue,
    input logic        [ DRAIN_SLOTS-1:0]      slot_active,
    input logic                                rsp_leaf,
    input leaf_index_t                         rsp_index,
    input logic                                turn_active,
    input logic                                cur_ready,
    input logic                                advance,
    input logic                                reread,
    input logic                                req_valid,
    input logic                                req_take,
    input mem_addr_t                           req_addr,
    input mem_tag_t                            req_tag
);

  // leaf data lands only in a buffer that sent a read
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_leaf |-> buf_state[rsp_index] == LEAF_READING);

  // the turn moves on or reads again only from a leaf it holds
  a_advance_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (advance || reread) |-> turn_active && cur_ready);
  a_advance_reread :
  assert property (@(posedge clk) disable iff (!rst_n) !(advance && reread));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_take |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_tag
  ));

  // every queued buffer is live, owned by its slot and named once; an orphan is still reading
  logic queue_ok;
  logic unique_ok;
  logic orphan_ok;

  always_comb begin
    queue_ok  = 1'b1;
    unique_ok = 1'b1;
    orphan_ok = 1'b1;
    for (int b = 0; b < LEAF_BUFFERS; b++) begin
      if (buf_orphan[b] && (buf_state[b] != LEAF_READING)) begin
        orphan_ok = 1'b0;
      end
    end
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      if (queue_count[s] > 2'd3) begin
        queue_ok = 1'b0;
      end
      for (int k = 0; k < 3; k++) begin
        if (k < int'(queue_count[s])) begin
          if ((buf_state[queue[s][k]] == LEAF_EMPTY) || buf_orphan[queue[s][k]]
              || (buf_slot[queue[s][k]] != drain_slot_t'(s))) begin
            queue_ok = 1'b0;
          end
          for (int t = 0; t < DRAIN_SLOTS; t++) begin
            for (int j = 0; j < 3; j++) begin
              if ((j < int'(queue_count[t])) && ((t != s) || (j != k))
                  && (queue[t][j] == queue[s][k])) begin
                unique_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  a_queue_live :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok);

  // a slot with nothing to fetch has let its buffers go by the next cycle
  for (genvar s = 0; s < DRAIN_SLOTS; s++) begin : g_slot
    a_inactive_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_active[s] |=> queue_count[s] == '0);
  end
  a_queue_unique :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok);
  a_orphan_reading :
  assert property (@(posedge clk) disable iff (!rst_n) orphan_ok);

endmodule

bind cro_emit_leaf cro_emit_leaf_chk u_cro_emit_leaf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .buf_state  (buf_state),
    .buf_orphan (buf_orphan),
    .buf_slot   (buf_slot),
    .queue_count(queue_count),
    .queue      (queue),
    .slot_active(slot_active),
    .rsp_leaf   (rsp_leaf),
    .rsp_index  (rsp_index),
    .turn_active(turn_active),
    .cur_ready  (cur_ready),
    .advance    (advance),
    .reread     (reread),
    .req_valid  (req_valid),
    .req_take   (req_take),
    .req_addr   (req_addr),
    .req_tag    (req_tag)
);
