module cro_emit_lane
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [ 6:0] replay_length,
    input logic [15:0] quantum_bytes,
    input logic        other_source_waiting,

    input  logic      cut_valid,
    output logic      cut_ready,
    input  data_t     cut_data,
    input  keep_t     cut_keep,
    input  logic      cut_last,
    input  pay_meta_t cut_meta,

    input logic     notice_valid,
    input flow_id_t notice_flow_id,
    input logic     notice_dir,
    input logic     notice_ctx_valid,

    output logic       scan_tvalid,
    input  logic       scan_tready,
    output data_t      scan_tdata,
    output keep_t      scan_tkeep,
    output logic       scan_tlast,
    output scan_user_t scan_tuser,

    input  logic  ctx_tvalid,
    output logic  ctx_tready,
    input  data_t ctx_tdata,

    output flow_id_t                         look_flow_id,
    output logic                             look_dir,
    input  logic                             look_present,
    input  logic                             look_ready,
    input  logic                             look_busy,
    input  cache_index_t                     look_index,
    input  logic         [CACHE_ENTRIES-1:0] entry_ready,

    output logic     prefetch_valid,
    output flow_id_t prefetch_flow_id,
    output logic     prefetch_dir,
    output logic     prefetch_ctx_valid,

    output logic         claim_valid,
    output flow_id_t     claim_flow_id,
    output logic         claim_dir,
    output logic         claim_ctx_valid,
    input  logic         claim_grant,
    input  logic         claim_present,
    input  cache_index_t claim_index,
    input  logic         rsp_valid,
    input  data_t        rsp_data,
    input  logic         rsp_fresh,
    input  logic         rsp_mode,
    input  logic         rsp_count_known,
    input  count_t       rsp_count,
    input  cache_index_t rsp_index,

    output logic         update_valid,
    input  logic         update_ready,
    output cache_index_t update_index,
    output data_t        update_data,
    output logic         update_mode,
    output count_t       update_count,

    output logic   [31:0] delivered_packets,
    output logic          stat_bytes_inc,
    output count_t        stat_bytes,
    output logic          stat_burst_inc,
    output logic          stat_miss_inc
);

  typedef enum logic [1:0] {
    ROUTE_NONE   = 2'd0,
    ROUTE_DIRECT = 2'd1,
    ROUTE_SIDE   = 2'd2
  } route_e;

  typedef enum logic [1:0] {
    BURST_IDLE   = 2'd0,
    BURST_WAIT   = 2'd1,
    BURST_HEADER = 2'd2,
    BURST_STREAM = 2'd3
  } burst_e;

  // lane fifo and head register
  logic fifo_valid;
  logic fifo_pop;
  beat_t fifo_beat;
  logic [$clog2(LANE_FIFO_BEATS+1)-1:0] fifo_count;
  logic fifo_mid;

  beat_t head_beat;
  logic head_valid;
  logic head_first;
  logic head_take;

  cro_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(LANE_FIFO_BEATS)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cut_valid),
      .in_ready (cut_ready),
      .in_data  ({cut_data, cut_keep, cut_last, cut_meta}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_beat),
      .count    (fifo_count)
  );

  assign fifo_pop = fifo_valid && (!head_valid || head_take);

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
  logic notice_head_valid;
  logic notice_pop;
  logic notice_head_ctx_valid;
  logic notice_in_ready;
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;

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

  assign notice_pop         = head_take && head_first;

  assign prefetch_valid     = notice_valid;
  assign prefetch_flow_id   = notice_flow_id;
  assign prefetch_dir       = notice_dir;
  assign prefetch_ctx_valid = notice_ctx_valid;

  // side queues
  logic side_push_valid;
  logic [SIDE_W-1:0] side_push_queue;
  logic side_push_ready;
  logic side_bind;
  logic [SIDE_W-1:0] side_bind_queue;
  logic [SIDE_QUEUES-1:0] side_hold;
  logic [SIDE_QUEUES-1:0] side_bound;
  flow_id_t [SIDE_QUEUES-1:0] side_flow_id;
  logic [SIDE_QUEUES-1:0] side_dir;
  logic [SIDE_QUEUES-1:0] side_more;
  logic [SIDE_QUEUES-1:0] side_valid;
  logic [SIDE_QUEUES-1:0] side_pop;
  beat_t [SIDE_QUEUES-1:0] side_beat;
  logic [SIDE_QUEUES-1:0] side_ctx_valid;

  cro_emit_side u_side (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (side_push_valid),
      .push_queue    (side_push_queue),
      .push_beat     (head_beat),
      .push_ctx_valid(notice_head_ctx_valid),
      .push_ready    (side_push_ready),
      .bind_valid    (side_bind),
      .bind_queue    (side_bind_queue),
      .bind_flow_id  (head_beat.meta.flow_id),
      .bind_dir      (head_beat.meta.dir),
      .hold          (side_hold),
      .bound         (side_bound),
      .bound_flow_id (side_flow_id),
      .bound_dir     (side_dir),
      .more          (side_more),
      .out_valid     (side_valid),
      .out_ready     (side_pop),
      .out_beat      (side_beat),
      .out_ctx_valid (side_ctx_valid)
  );

  // head routing
  route_e route;
  logic [SIDE_W-1:0] route_queue;
  logic [SIDE_QUEUES-1:0] side_match;
  logic [SIDE_QUEUES-1:0] side_free;
  logic side_matched;
  logic side_any_free;
  logic [SIDE_W-1:0] match_queue;
  logic [SIDE_W-1:0] free_queue;
  logic head_decide;
  logic head_step_aside;
  logic head_candidate;

  assign look_flow_id = head_beat.meta.flow_id;
  assign look_dir     = head_beat.meta.dir;

  always_comb begin
    side_match  = '0;
    side_free   = '0;
    match_queue = '0;
    free_queue  = '0;
    for (int s = SIDE_QUEUES - 1; s >= 0; s--) begin
      side_match[s] = side_bound[s] && (side_flow_id[s] == head_beat.meta.flow_id)
          && (side_dir[s] == head_beat.meta.dir);
      side_free[s] = !side_bound[s];
      if (side_match[s]) begin
        match_queue = SIDE_W'(unsigned'(s));
      end
      if (side_free[s]) begin
        free_queue = SIDE_W'(unsigned'(s));
      end
    end
  end

  assign side_matched = side_match != '0;
  assign side_any_free = side_free != '0;

  // a new packet at the head either joins its side queue, steps aside, or waits for a claim
  assign head_decide = head_valid && head_first && (route == ROUTE_NONE) && notice_head_valid;
  assign head_step_aside = head_decide && !side_matched && !look_ready && side_any_free;
  assign head_candidate = head_decide && !side_matched && look_ready;

  always_comb begin
    side_push_valid = 1'b0;
    side_push_queue = route_queue;
    side_bind       = 1'b0;
    side_bind_queue = free_queue;
    if (head_valid && (route == ROUTE_SIDE)) begin
      side_push_valid = 1'b1;
    end else if (head_decide && side_matched) begin
      side_push_valid = 1'b1;
      side_push_queue = match_queue;
    end else if (head_step_aside) begin
      side_push_valid = 1'b1;
      side_push_queue = free_queue;
      side_bind       = side_push_ready;
    end
  end

  // entry each side queue waits for, learned from the head lookup or a refused claim
  logic [SIDE_QUEUES-1:0] side_known;
  cache_index_t [SIDE_QUEUES-1:0] side_index;
  logic claim_refused;

  // burst former
  burst_e state;
  logic burst_side;
  logic [SIDE_W-1:0] burst_queue;
  flow_id_t burst_flow_id;
  logic burst_dir;
  logic burst_mode;
  cache_index_t burst_index;
  seq_t burst_offset;
  logic burst_gap;
  frame_len_t packet_position;
  logic [16:0] quantum_used;
  data_t history;
  count_t history_count;
  data_t header_data;
  keep_t header_keep;
  scan_user_t header_user;

  logic prefer_side;
  logic [SIDE_W-1:0] side_pointer;
  logic [SIDE_QUEUES-1:0] side_can;
  logic side_pick_valid;
  logic [SIDE_W-1:0] side_pick;
  logic pick_main;
  logic pick_side;
  logic claim_room;

  logic outstanding_in_ready;
  logic update_replay_valid;

  assign claim_room = (state == BURST_IDLE) && outstanding_in_ready && !update_replay_valid;

  always_comb begin
    side_can = '0;
    for (int s = 0; s < SIDE_QUEUES; s++) begin
      side_can[s] = side_bound[s] && side_valid[s]
          && (!side_known[s] || entry_ready[side_index[s]]);
    end
    side_pick_valid = 1'b0;
    side_pick       = side_pointer;
    for (int k = SIDE_QUEUES - 1; k >= 0; k--) begin
      if (side_can[side_pointer+SIDE_W'(unsigned'(k))]) begin
        side_pick_valid = 1'b1;
        side_pick       = side_pointer + SIDE_W'(unsigned'(k));
      end
    end
  end

  assign pick_main = claim_room && head_candidate && !(prefer_side && side_pick_valid);
  assign pick_side = claim_room && !pick_main && side_pick_valid;
  assign claim_refused = pick_side && !claim_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_known <= '0;
    end else if (side_bind) begin
      side_known[side_bind_queue] <= look_present;
    end else if (claim_refused) begin
      side_known[side_pick] <= claim_present;
    end
  end

  always_ff @(posedge clk) begin
    if (side_bind) begin
      side_index[side_bind_queue] <= look_index;
    end else if (claim_refused) begin
      side_index[side_pick] <= claim_index;
    end
  end

  always_comb begin
    claim_valid     = pick_main || pick_side;
    claim_flow_id   = head_beat.meta.flow_id;
    claim_dir       = head_beat.meta.dir;
    claim_ctx_valid = notice_head_ctx_valid;
    if (pick_side) begin
      claim_flow_id   = side_beat[side_pick].meta.flow_id;
      claim_dir       = side_beat[side_pick].meta.dir;
      claim_ctx_valid = side_ctx_valid[side_pick];
    end
  end

  // stream source
  beat_t  source_beat;
  logic   source_valid;
  logic   load_ok;
  logic   data_load;
  count_t beat_bytes;
  logic   continue_main;
  logic   continue_source;
  logic   continue_burst;
  logic   end_of_packet;
  logic   stream_end;
  data_t  history_next;
  count_t history_count_next;
  logic   quantum_left;

  assign source_beat = burst_side ? side_beat[burst_queue] : head_beat;
  assign source_valid = burst_side ? side_valid[burst_queue] :
      (head_valid && (route == ROUTE_DIRECT) && (notice_head_valid || !head_first));

  logic o_valid;
  data_t o_data;
  keep_t o_keep;
  logic o_last;
  scan_user_t o_user;

  assign load_ok       = !o_valid || scan_tready;
  assign data_load     = (state == BURST_STREAM) && source_valid && load_ok;
  assign beat_bytes    = count_t'($countones(source_beat.keep));
  assign end_of_packet = source_beat.last;
  assign stream_end    = source_beat.meta.end_of_stream || source_beat.meta.abort;

  logic side_matched_next;

  always_comb begin
    side_matched_next = 1'b0;
    for (int s = 0; s < SIDE_QUEUES; s++) begin
      if (side_bound[s] && (side_flow_id[s] == burst_flow_id) && (side_dir[s] == burst_dir)) begin
        side_matched_next = 1'b1;
      end
    end
  end

  // the next packet must already be queued behind this one, and of the same direction
  assign continue_main = fifo_valid && (fifo_beat.meta.flow_id == burst_flow_id)
      && (fifo_beat.meta.dir == burst_dir) && !side_matched_next;
  // the quantum only ends a burst while another source of the lane waits for it
  assign quantum_left = !other_source_waiting
      || ((quantum_used + 17'(beat_bytes)) < {1'b0, quantum_bytes});
  assign continue_source = burst_side ? side_more[burst_queue] : continue_main;
  assign continue_burst = !stream_end && quantum_left && continue_source;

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

  logic header_needed;
  logic header_direct;
  data_t header_next_data;
  keep_t header_next_keep;
  scan_user_t header_next_user;

  assign header_needed = !rsp_mode || (replay_bytes != '0);
  assign header_direct = (state == BURST_WAIT) && header_needed && load_ok;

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
    if (!rst_n) begin
      state        <= BURST_IDLE;
      burst_side   <= 1'b0;
      prefer_side  <= 1'b0;
      side_pointer <= '0;
    end else begin
      case (state)
        BURST_IDLE: begin
          if (claim_grant) begin
            state      <= BURST_WAIT;
            burst_side <= pick_side;
          end else begin
            // alternate so that a waiting side queue cannot hold off the head
            prefer_side <= !prefer_side;
            if (side_pick_valid) begin
              side_pointer <= side_pick + SIDE_W'(unsigned'(1));
            end
          end
        end
        BURST_WAIT: begin
          // the header goes straight out unless the scanner holds the previous beat
          state <= (header_needed && !load_ok) ? BURST_HEADER : BURST_STREAM;
        end
        BURST_HEADER: begin
          if (load_ok) begin
            state <= BURST_STREAM;
          end
        end
        BURST_STREAM: begin
          if (data_load && end_of_packet && !continue_burst) begin
            state <= BURST_IDLE;
          end
        end
        default: state <= BURST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (claim_grant) begin
      burst_queue   <= side_pick;
      burst_flow_id <= claim_flow_id;
      burst_dir     <= claim_dir;
      burst_offset  <= pick_side ? side_beat[side_pick].meta.offset : head_beat.meta.offset;
      burst_gap     <= pick_side ? side_beat[side_pick].meta.gap : head_beat.meta.gap;
      quantum_used  <= '0;
    end
    if (state == BURST_WAIT) begin
      burst_mode <= rsp_mode;
      burst_index <= rsp_index;
      history <= rsp_data;
      history_count <= replay_known;
      header_user <= header_next_user;
      header_data <= header_next_data;
      header_keep <= header_next_keep;
    end
    if (data_load) begin
      history       <= history_next;
      history_count <= history_count_next;
    end

    // saturate past any quantum, because an uncontested burst has no length limit
    if (data_load && !quantum_used[16]) begin
      quantum_used <= quantum_used + 17'(beat_bytes);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_position <= '0;
    end else if (data_load) begin
      packet_position <= end_of_packet ? '0 : packet_position + frame_len_t'(beat_bytes);
    end
  end

  // route of the packet at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route       <= ROUTE_NONE;
      route_queue <= '0;
    end else begin
      if (pick_main && claim_grant) begin
        route <= ROUTE_DIRECT;
      end else if (head_take && head_beat.last) begin
        route <= (data_load && !burst_side && continue_burst) ? ROUTE_DIRECT : ROUTE_NONE;
      end else if (head_take && (route == ROUTE_NONE)) begin
        route       <= ROUTE_SIDE;
        route_queue <= side_push_queue;
      end
    end
  end

  assign head_take = (side_push_valid && side_push_ready) || (data_load && !burst_side);

  always_comb begin
    side_pop = '0;
    side_pop[burst_queue] = data_load && burst_side;
  end

  always_comb begin
    side_hold = '0;
    if (route == ROUTE_SIDE) begin
      side_hold[route_queue] = 1'b1;
    end
    if (state != BURST_IDLE && burst_side) begin
      side_hold[burst_queue] = 1'b1;
    end
  end

  // scanner output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
    end else if (header_direct || ((state == BURST_HEADER) && load_ok)) begin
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
    end else if ((state == BURST_HEADER) && load_ok) begin
      o_data <= header_data;
      o_keep <= header_keep;
      o_last <= 1'b0;
      o_user <= header_user;
    end else if (data_load) begin
      o_data <= source_beat.data;
      o_keep <= source_beat.keep;
      o_last <= end_of_packet && !continue_burst;
      o_user <= '{
          flow_id: source_beat.meta.flow_id,
          dir: source_beat.meta.dir,
          offset: source_beat.meta.offset + seq_t'(packet_position),
          gap: source_beat.meta.gap && (packet_position == '0),
          kind: BEAT_DATA,
          fresh: 1'b0,
          end_of_stream: end_of_packet && source_beat.meta.end_of_stream,
          abort: end_of_packet && source_beat.meta.abort
      };
    end
  end

  assign scan_tvalid = rst_n && o_valid;
  assign scan_tdata  = o_data;
  assign scan_tkeep  = o_keep;
  assign scan_tlast  = o_last;
  assign scan_tuser  = o_user;

  // replay write-back at the end of a replay-mode burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_replay_valid <= 1'b0;
    end else if (data_load && end_of_packet && !continue_burst && burst_mode) begin
      update_replay_valid <= 1'b1;
    end else if (update_ready) begin
      update_replay_valid <= 1'b0;
    end
  end

  data_t  update_replay_data;
  count_t update_replay_count;

  always_ff @(posedge clk) begin
    if (data_load && end_of_packet && !continue_burst) begin
      update_replay_data  <= history_next;
      update_replay_count <= history_count_next;
    end
  end

  // context returns, paired with bursts in order
  logic outstanding_valid;
  cache_index_t outstanding_index;
  logic [$clog2(OUTSTANDING+1)-1:0] outstanding_count;
  logic return_valid;
  logic return_pop;
  data_t return_data;
  logic [1:0] return_count;

  cro_fifo #(
      .WIDTH(CACHE_INDEX_W),
      .DEPTH(OUTSTANDING)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid && !rsp_mode),
      .in_ready (outstanding_in_ready),
      .in_data  (rsp_index),
      .out_valid(outstanding_valid),
      .out_ready(return_pop && outstanding_valid),
      .out_data (outstanding_index),
      .count    (outstanding_count)
  );

  cro_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(2)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_tvalid),
      .in_ready (ctx_tready),
      .in_data  (ctx_tdata),
      .out_valid(return_valid),
      .out_ready(return_pop),
      .out_data (return_data),
      .count    (return_count)
  );

  // a return with no burst waiting for it is dropped
  assign return_pop = return_valid && !update_replay_valid && (!outstanding_valid || update_ready);

  always_comb begin
    if (update_replay_valid) begin
      update_valid = 1'b1;
      update_index = burst_index;
      update_data  = update_replay_data;
      update_mode  = 1'b1;
      update_count = update_replay_count;
    end else begin
      update_valid = return_valid && outstanding_valid;
      update_index = outstanding_index;
      update_data  = return_data;
      update_mode  = 1'b0;
      update_count = '0;
    end
  end

  // counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_packets <= '0;
      stat_bytes_inc    <= 1'b0;
      stat_bytes        <= '0;
      stat_burst_inc    <= 1'b0;
      stat_miss_inc     <= 1'b0;
    end else begin
      if (data_load && end_of_packet) begin
        delivered_packets <= delivered_packets + 32'd1;
      end
      stat_bytes_inc <= data_load && (beat_bytes != '0);
      stat_bytes     <= beat_bytes;
      stat_burst_inc <= claim_grant;
      stat_miss_inc  <= head_step_aside && side_push_ready && !look_busy;
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy counts are read by the checker
  logic unused;
  assign unused = notice_in_ready ^ (^fifo_count) ^ (^notice_count)
      ^ (^outstanding_count) ^ (^return_count);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
