module cro_emit_ring_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     ring_we,
    input drain_ring_t                              ring_waddr,
    input logic        [      DRAIN_RING_BEATS-1:0] ring_full,
    input logic                                     piece_valid,
    input logic                                     piece_ready,
    input logic        [$clog2(DRAIN_PIECES+1)-1:0] piece_count,
    input logic                                     stage_valid,
    input logic        [                       1:0] out_count,
    input logic                                     beat_pop
);

  // read data never lands on a beat the lane has not read yet
  a_ring_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) ring_we |-> !ring_full[ring_waddr]);
  a_ring_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_we |-> int'(ring_waddr) < DRAIN_RING_BEATS);

  a_piece_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |-> piece_ready);
  a_piece_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(piece_count) <= DRAIN_PIECES);

  // the two output entries never overflow
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> (out_count < 2'd2) || beat_pop);

endmodule

bind cro_emit_ring cro_emit_ring_chk u_cro_emit_ring_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ring_we    (ring_we),
    .ring_waddr (ring_waddr),
    .ring_full  (ring_full),
    .piece_valid(piece_valid),
    .piece_ready(piece_ready),
    .piece_count(piece_count),
    .stage_valid(stage_valid),
    .out_count  (out_count),
    .beat_pop   (beat_pop)
);
