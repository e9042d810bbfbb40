module cro_parse_rx_chk
  import cro_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                enable,
    input logic                in_frame,
    input logic                rx_valid,
    input logic                rx_ready,
    input logic                rx_last,
    input logic [RING_PTR_W:0] ring_wr,
    input logic [RING_PTR_W:0] ring_free_ptr,
    input logic                ring_we,
    input logic                fe_push,
    input logic                fe_in_ready
);

  logic [RING_PTR_W:0] ring_used;

  assign ring_used = ring_wr - ring_free_ptr;

  // ring occupancy and overwrite
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_BEATS[RING_PTR_W:0]);
  a_ring_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_we |-> ring_used < RING_BEATS[RING_PTR_W:0]);

  // pause only at a frame boundary
  a_pause_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !enable && !in_frame |-> !rx_ready);
  a_frame_end_clears :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_ready && rx_last
      |=> !in_frame);

  // frame end records never refused
  a_end_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fe_push |-> fe_in_ready);

endmodule

bind cro_parse_rx cro_parse_rx_chk u_cro_parse_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .in_frame     (port_in_frame),
    .rx_valid     (rx_valid),
    .rx_ready     (rx_ready),
    .rx_last      (rx_last),
    .ring_wr      (ring_wr),
    .ring_free_ptr(ring_free_ptr),
    .ring_we      (ring_we),
    .fe_push      (t4_valid),
    .fe_in_ready  (fe_in_ready)
);
