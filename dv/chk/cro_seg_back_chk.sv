module cro_seg_back_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        reserve_valid,
    input logic                        reserve_ready,
    input logic [RESERVE_BLOCKS_W-1:0] reserve_blocks,
    input logic [ RESERVE_NODES_W-1:0] reserve_nodes,
    input logic                        reserve_array,
    input logic                        grant_valid,
    input logic                        block_pop,
    input logic                        node_pop,
    input logic                        array_pop,
    input logic                        commit_valid,
    input logic                        commit_ready,
    input store_outcome_e              commit_outcome,
    input logic [RESERVE_BLOCKS_W-1:0] commit_blocks,
    input logic [ RESERVE_NODES_W-1:0] commit_nodes,
    input logic                        commit_new_array,
    input logic                        item_valid,
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input logic                        root_pop,
    input logic                        fresh_root_valid,
    input logic                        fresh_leaf_valid,
    input logic                        emit_root,
    input logic                        emit_leaf
);

  // pointers popped for the operation being built
  logic       asked;
  logic [6:0] blocks_popped;
  logic [3:0] nodes_popped;
  logic       array_popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked         <= 1'b0;
      blocks_popped <= '0;
      nodes_popped  <= '0;
      array_popped  <= 1'b0;
    end else begin
      if (reserve_valid && reserve_ready) begin
        asked <= 1'b1;
      end
      if (grant_valid) begin
        asked <= 1'b0;
      end
      if (commit_valid && commit_ready) begin
        blocks_popped <= '0;
        nodes_popped  <= '0;
        array_popped  <= 1'b0;
      end else begin
        blocks_popped <= blocks_popped + 7'(block_pop);
        nodes_popped  <= nodes_popped + 4'(node_pop);
        array_popped  <= array_popped || array_pop;
      end
    end
  end

  // a store commits with exactly the pointers it reserved, a refused one with none
  a_commit_popped_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_ready |->
      (commit_outcome == STORE_DONE) ?
      (blocks_popped == 7'(commit_blocks) && nodes_popped == 4'(commit_nodes) &&
       array_popped == commit_new_array) :
      (blocks_popped == '0 && nodes_popped == '0 && !array_popped));

  // handshakes hold until taken
  a_reserve_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid && !reserve_ready |=> reserve_valid && $stable(reserve_blocks) &&
      $stable(reserve_nodes) && $stable(reserve_array));
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> alloc_valid);
  a_items_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> !alloc_valid);
  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !asked);

  // The new-node flag follows one popped root and one popped leaf, so a node of either kind may
  // be popped only once the one before it has had its first write.
  a_fresh_root_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_pop && root_pop |-> !fresh_root_valid || emit_root);
  a_fresh_leaf_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_pop && !root_pop |-> !fresh_leaf_valid || emit_leaf);

endmodule

bind cro_seg_back cro_seg_back_chk u_cro_seg_back_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reserve_valid (reserve_valid),
    .reserve_ready (reserve_ready),
    .reserve_blocks(reserve_blocks),
    .reserve_nodes (reserve_nodes),
    .reserve_array (reserve_array),
    .grant_valid   (grant_valid),
    .block_pop     (block_pop),
    .node_pop      (node_pop),
    .array_pop     (array_pop),
    .commit_valid    (commit_valid),
    .commit_ready    (commit_ready),
    .commit_outcome  (g_outcome),
    .commit_blocks   (g.decision.blocks),
    .commit_nodes    (g.decision.nodes),
    .commit_new_array(g.new_array),
    .item_valid    (item_valid),
    .alloc_valid   (alloc_valid),
    .alloc_ready   (alloc_ready),
    .root_pop        (g_state == G_NEW_ROOT),
    .fresh_root_valid(fresh_root_valid),
    .fresh_leaf_valid(fresh_leaf_valid),
    .emit_root       (emit_root),
    .emit_leaf       (emit_leaf)
);
