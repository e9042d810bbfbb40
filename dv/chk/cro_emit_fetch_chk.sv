module cro_emit_fetch_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [DRAIN_RING_W:0] ring_space,
    input logic                  ring_release,
    input logic                  block_issue,
    input logic [           1:0] beat_span,
    input logic                  block_held,
    input logic                  leaf_req_valid,
    input logic                  leaf_req_take,
    input logic                  req_valid,
    input logic                  req_ready
);

  // ring space counts beats not yet claimed by a read, so reads in flight always fit the ring
  a_ring_space_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_space) <= DRAIN_RING_BEATS);
  a_block_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_issue |-> int'(ring_space) >= int'(beat_span) + 1);
  a_release_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_release |-> int'(ring_space) < DRAIN_RING_BEATS);

  // a waiting leaf read goes before the next block read, and only from an idle port register
  a_leaf_first :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_req_valid |-> !block_issue);
  a_leaf_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_req_take |-> leaf_req_valid && !block_held && req_valid && req_ready);

endmodule

bind cro_emit_fetch cro_emit_fetch_chk u_cro_emit_fetch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_space    (ring_space),
    .ring_release  (ring_release),
    .block_issue   (block_issue),
    .beat_span     (beat_span),
    .block_held    (block_held),
    .leaf_req_valid(leaf_req_valid),
    .leaf_req_take (leaf_req_take),
    .req_valid     (req_valid),
    .req_ready     (req_ready)
);
