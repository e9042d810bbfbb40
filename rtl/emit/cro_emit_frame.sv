module cro_emit_frame
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] replay_length,

    input logic     header_wait,
    input logic     header_held,
    input logic     data_load,
    input logic     burst_end,
    input flow_id_t burst_flow_id,
    input logic     burst_dir,
    input seq_t     burst_offset,
    input logic     burst_gap,

    input data_t  rsp_data,
    input logic   rsp_fresh,
    input logic   rsp_mode,
    input logic   rsp_count_known,
    input count_t rsp_count,

    input  beat_t  source_beat,
    input  count_t beat_bytes,
    output logic   load_ok,
    output logic   header_needed,
    output data_t  history_next,
    output count_t history_count_next,

    output logic       scan_tvalid,
    input  logic       scan_tready,
    output data_t      scan_tdata,
    output keep_t      scan_tkeep,
    output logic       scan_tlast,
    output scan_user_t scan_tuser
);

  logic o_valid;
  data_t o_data;
  keep_t o_keep;
  logic o_last;
  scan_user_t o_user;
  frame_len_t packet_position;
  data_t history;
  count_t history_count;
  data_t header_data;
  keep_t header_keep;
  scan_user_t header_user;

  assign load_ok = !o_valid || scan_tready;

  // replay history, reset by a gap
  always_comb begin
    if (source_beat.meta.gap && (packet_position == '0)) begin
      history_next       = history_shift('0, source_beat.data, beat_bytes);
      history_count_next = beat_bytes;
    end else begin
      history_next       = history_shift(history, source_beat.data, beat_bytes);
      history_count_next = history_grow(history_count, beat_bytes);
    end
  end

  // header beat from the claimed slot
  count_t replay_limit;
  count_t replay_known;
  count_t replay_bytes;

  assign replay_limit = (replay_length > 7'(unsigned'(BEAT_BYTES))) ? count_t'(BEAT_BYTES) :
      count_t'(replay_length);

  always_comb begin
    if (rsp_fresh || burst_gap) begin
      replay_known = '0;
    end else if (rsp_count_known) begin
      replay_known = rsp_count;
    end else begin
      replay_known = (burst_offset < seq_t'(BEAT_BYTES)) ? count_t'(burst_offset) :
          count_t'(BEAT_BYTES);
    end
    replay_bytes = (replay_known < replay_limit) ? replay_known : replay_limit;
  end

  logic header_direct;
  data_t header_next_data;
  keep_t header_next_keep;
  scan_user_t header_next_user;

  assign header_needed = !rsp_mode || (replay_bytes != '0);
  assign header_direct = header_wait && header_needed && load_ok;

  always_comb begin
    header_next_user = '{
        flow_id: burst_flow_id,
        dir: burst_dir,
        offset: rsp_mode ? burst_offset - seq_t'(replay_bytes) : burst_offset,
        gap: 1'b0,
        kind: rsp_mode ? BEAT_REPLAY : BEAT_CONTEXT,
        fresh: !rsp_mode && rsp_fresh,
        end_of_stream: 1'b0,
        abort: 1'b0
    };
    if (rsp_mode) begin
      header_next_data = history_tail(rsp_data, replay_bytes);
      header_next_keep = keep_of(replay_bytes);
    end else begin
      header_next_data = rsp_fresh ? '0 : rsp_data;
      header_next_keep = '1;
    end
  end

  always_ff @(posedge clk) begin
    if (header_wait) begin
      history       <= rsp_data;
      history_count <= replay_known;
      header_user   <= header_next_user;
      header_data   <= header_next_data;
      header_keep   <= header_next_keep;
    end
    if (data_load) begin
      history       <= history_next;
      history_count <= history_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_position <= '0;
    end else if (data_load) begin
      packet_position <= source_beat.last ? '0 : packet_position + frame_len_t'(beat_bytes);
    end
  end

  // scanner output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
    end else if (header_direct || (header_held && load_ok)) begin
      o_valid <= 1'b1;
    end else if (data_load) begin
      o_valid <= 1'b1;
    end else if (scan_tready) begin
      o_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_direct) begin
      o_data <= header_next_data;
      o_keep <= header_next_keep;
      o_last <= 1'b0;
      o_user <= header_next_user;
    end else if (header_held && load_ok) begin
      o_data <= header_data;
      o_keep <= header_keep;
      o_last <= 1'b0;
      o_user <= header_user;
    end else if (data_load) begin
      o_data <= source_beat.data;
      o_keep <= source_beat.keep;
      o_last <= burst_end;
      o_user <= '{
          flow_id: source_beat.meta.flow_id,
          dir: source_beat.meta.dir,
          offset: source_beat.meta.offset + seq_t'(packet_position),
          gap: source_beat.meta.gap && (packet_position == '0),
          kind: BEAT_DATA,
          fresh: 1'b0,
          end_of_stream: source_beat.last && source_beat.meta.end_of_stream,
          abort: source_beat.last && source_beat.meta.abort
      };
    end
  end

  assign scan_tvalid = rst_n && o_valid;
  assign scan_tdata  = o_data;
  assign scan_tkeep  = o_keep;
  assign scan_tlast  = o_last;
  assign scan_tuser  = o_user;

endmodule
