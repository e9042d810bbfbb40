module cro_emit_ring
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   piece_valid,
    output logic   piece_ready,
    input  piece_t piece,

    input logic     rsp_valid,
    input data_t    rsp_data,
    input mem_tag_t rsp_tag,
    input logic     rsp_last,

    input flow_id_t [DRAIN_SLOTS-1:0] slot_flow_id,
    input logic     [DRAIN_SLOTS-1:0] slot_dir,
    input logic     [DRAIN_SLOTS-1:0] slot_ctx_valid,

    output logic ring_release,

    output logic        beat_valid,
    output beat_t       beat,
    output logic        beat_more,
    output logic        beat_ctx_valid,
    input  logic        beat_pop,
    output logic        stop_delivered,
    output drain_slot_t stop_slot,

    output logic       free_valid,
    input  logic       free_ready,
    output block_ptr_t free_ptr
);

  localparam int OUT_DEPTH = 2;

  typedef struct packed {
    drain_slot_t slot;
    logic [5:0]  first;
    logic [6:0]  last;
    seq_t        offset;
    logic        gap;
    logic        reaches_stop;
    logic        end_of_stream;
    logic        aborted;
  } stage_t;

  typedef struct packed {
    beat_t       beat;
    drain_slot_t slot;
    logic        reaches_stop;
    logic        ctx_valid;
  } out_t;

  // pieces in issue order
  logic head_valid;
  logic head_pop;
  piece_t head;
  logic [$clog2(DRAIN_PIECES+1)-1:0] piece_count;

  cro_fifo #(
      .WIDTH($bits(piece_t)),
      .DEPTH(DRAIN_PIECES)
  ) u_pieces (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (piece_valid),
      .in_ready (piece_ready),
      .in_data  (piece),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (piece_count)
  );

  // block data lands at its tag plus the beat number of the burst
  logic [1:0] rsp_beat;
  logic ring_we;
  drain_ring_t ring_waddr;
  logic [DRAIN_RING_BEATS-1:0] ring_full;
  drain_ring_t ring_rd;
  logic ring_re;
  data_t ring_rdata;

  assign ring_we    = rsp_valid && (rsp_tag[MEM_TAG_W-1-:LEAF_TAG_W] != LEAF_TAG);
  assign ring_waddr = ring_add(drain_ring_t'(rsp_tag), {1'b0, rsp_beat});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_beat <= '0;
    end else if (rsp_valid) begin
      rsp_beat <= rsp_last ? '0 : rsp_beat + 2'd1;
    end
  end

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DRAIN_RING_BEATS)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(ring_waddr),
      .wdata(rsp_data),
      .re   (ring_re),
      .raddr(ring_rd),
      .rdata(ring_rdata)
  );

  // read stage: one beat of the head piece per cycle
  logic [1:0] piece_beat;
  seq_t piece_offset;
  seq_t beat_offset;
  logic [6:0] beat_first;
  logic [6:0] beat_last;
  logic beat_is_last;
  logic stage_valid;
  stage_t stage;
  logic [1:0] out_count;
  logic room;
  logic take_data;
  logic take_end;
  logic take_free;
  logic free_room;

  assign room = ({1'b0, out_count} + {2'b0, stage_valid} - {2'b0, beat_pop}) < 3'(unsigned'(OUT_DEPTH));
  assign free_room = !free_valid || free_ready;

  assign beat_offset = (piece_beat == '0) ? head.offset : piece_offset;
  assign beat_first = (piece_beat == '0) ? {1'b0, head.first} : 7'd0;
  assign beat_is_last = piece_beat == head.beats;
  assign beat_last = beat_is_last ? head.last : 7'd64;

  assign take_data = head_valid && (head.kind == PIECE_DATA) && ring_full[ring_rd] && room
      && !(beat_is_last && head.free && !free_room);
  assign take_end = head_valid && (head.kind == PIECE_END) && room;
  assign take_free = head_valid && (head.kind == PIECE_FREE) && free_room;
  assign head_pop = (take_data && beat_is_last) || take_end || take_free;
  assign ring_re = take_data;
  assign ring_release = take_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_full  <= '0;
      ring_rd    <= '0;
      piece_beat <= '0;
    end else begin
      if (ring_we) begin
        ring_full[ring_waddr] <= 1'b1;
      end
      if (take_data) begin
        ring_full[ring_rd] <= 1'b0;
        ring_rd            <= ring_add(ring_rd, 3'd1);
        piece_beat         <= beat_is_last ? '0 : piece_beat + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_data) begin
      piece_offset <= beat_offset + seq_t'(unsigned'(beat_last - beat_first));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= take_data || take_end;
    end
  end

  always_ff @(posedge clk) begin
    if (take_data || take_end) begin
      stage <= '{
          slot: head.slot,
          first: take_end ? 6'd0 : beat_first[5:0],
          last: take_end ? 7'd0 : beat_last,
          offset: take_end ? head.offset : beat_offset,
          gap: head.gap && (piece_beat == '0),
          reaches_stop: head.reaches_stop && (take_end || beat_is_last),
          end_of_stream: head.end_of_stream && (take_end || beat_is_last),
          aborted: head.aborted && (take_end || beat_is_last)
      };
    end
  end

  // block frees once the block's data is back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else if ((take_data && beat_is_last && head.free) || take_free) begin
      free_valid <= 1'b1;
    end else if (free_ready) begin
      free_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if ((take_data && beat_is_last && head.free) || take_free) begin
      free_ptr <= head.block;
    end
  end

  // realign and hand to the lane
  count_t stage_bytes;
  out_t   stage_out;

  assign stage_bytes = count_t'(stage.last - {1'b0, stage.first});

  always_comb begin
    stage_out.beat.data = ring_rdata >> {stage.first, 3'b000};
    stage_out.beat.keep = keep_of(stage_bytes);
    stage_out.beat.last = 1'b1;
    stage_out.beat.meta = '{
        flow_id: slot_flow_id[stage.slot],
        dir: slot_dir[stage.slot],
        offset: stage.offset,
        length: frame_len_t'(stage_bytes),
        plan: '0,
        gap: stage.gap,
        end_of_stream: stage.end_of_stream,
        abort: stage.aborted
    };
    stage_out.slot = stage.slot;
    stage_out.reaches_stop = stage.reaches_stop;
    stage_out.ctx_valid = slot_ctx_valid[stage.slot];
  end

  out_t out_entry[OUT_DEPTH];
  logic out_rd;
  logic out_wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
      out_rd    <= 1'b0;
      out_wr    <= 1'b0;
    end else begin
      out_count <= out_count + 2'(stage_valid) - 2'(beat_pop);
      if (stage_valid) begin
        out_wr <= !out_wr;
      end
      if (beat_pop) begin
        out_rd <= !out_rd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      out_entry[out_wr] <= stage_out;
    end
  end

  out_t out_head;
  drain_slot_t next_slot;

  assign out_head = out_entry[out_rd];
  assign next_slot = out_entry[!out_rd].slot;

  assign beat_valid = out_count != '0;
  assign beat = out_head.beat;
  assign beat_ctx_valid = out_head.ctx_valid;

  // the burst may run on only into data of the same slot that is already issued
  always_comb begin
    if (out_head.reaches_stop) begin
      beat_more = 1'b0;
    end else if (out_count > 2'd1) begin
      beat_more = next_slot == out_head.slot;
    end else if (stage_valid) begin
      beat_more = stage.slot == out_head.slot;
    end else begin
      beat_more = head_valid && (head.kind != PIECE_FREE) && (head.slot == out_head.slot);
    end
  end

  assign stop_delivered = beat_pop && out_head.reaches_stop;
  assign stop_slot = out_head.slot;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the occupancy is read by the checker
  logic unused;
  assign unused = ^piece_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
