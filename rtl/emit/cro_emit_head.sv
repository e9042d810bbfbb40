module cro_emit_head
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      cut_valid,
    output logic      cut_ready,
    input  data_t     cut_data,
    input  logic      cut_last,
    input  pay_meta_t cut_meta,

    input  logic notice_valid,
    input  logic notice_ctx_valid,
    output logic notice_in_ready,
    input  logic notice_done,

    output logic                                      fifo_valid,
    output pay_meta_t                                 fifo_meta,
    output logic      [$clog2(LANE_FIFO_BEATS+1)-1:0] fifo_count,

    output logic  head_valid,
    output logic  head_first,
    output beat_t head_beat,
    input  logic  head_take,

    output logic                                     notice_head_valid,
    output logic                                     notice_head_ctx_valid,
    output logic                                     notice_pop,
    output logic                                     notice_taken,
    output notice_seq_t                              head_seq,
    output logic        [$clog2(NOTICE_DEPTH+1)-1:0] notice_count
);

  // lane fifo and head register
  logic fifo_pop;
  stored_t fifo_stored;
  beat_t fifo_beat;
  logic fifo_mid;

  cro_fifo #(
      .WIDTH(STORED_W),
      .DEPTH(LANE_FIFO_BEATS),
      .AHEAD(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cut_valid),
      .in_ready (cut_ready),
      .in_data  ({cut_data, cut_last, cut_meta}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_stored),
      .count    (fifo_count)
  );

  assign fifo_beat = beat_of(fifo_stored);
  assign fifo_meta = fifo_beat.meta;
  assign fifo_pop  = fifo_valid && (!head_valid || head_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_first <= 1'b1;
      fifo_mid   <= 1'b0;
    end else begin
      if (!head_valid || head_take) begin
        head_valid <= fifo_valid;
      end
      if (fifo_pop) begin
        head_first <= !fifo_mid;
        fifo_mid   <= !fifo_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      head_beat <= fifo_beat;
    end
  end

  // notices, one per packet in payload order
  cro_fifo #(
      .WIDTH(1),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (notice_valid),
      .in_ready (notice_in_ready),
      .in_data  (notice_ctx_valid),
      .out_valid(notice_head_valid),
      .out_ready(notice_pop),
      .out_data (notice_head_ctx_valid),
      .count    (notice_count)
  );

  assign notice_pop = head_take && head_first;

  // notices the cache has taken, each holding its entry until the packet leaves the head
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notices_taken;

  assign notice_taken = notices_taken != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notices_taken <= '0;
      head_seq      <= '0;
    end else begin
      if (notice_pop) begin
        head_seq <= head_seq + notice_seq_t'(1);
      end
      notices_taken <= notices_taken + $bits(
          notices_taken
      )'(notice_done) - $bits(
          notices_taken
      )'(notice_pop);
    end
  end

endmodule
