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

    input  logic  drain_valid,
    input  beat_t drain_beat,
    input  logic  drain_more,
    input  logic  drain_ctx_valid,
    input  seq_t  drain_gap_bytes,
    output logic  drain_pop,

    output logic     [SIDE_QUEUES-1:0] side_bound,
    output flow_id_t [SIDE_QUEUES-1:0] side_flow_id,
    output logic     [SIDE_QUEUES-1:0] side_dir,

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
    output flow_id_t                         ahead_flow_id,
    output logic                             ahead_dir,
    input  logic                             ahead_ready,

    output logic        prefetch_valid,
    output flow_id_t    prefetch_flow_id,
    output logic        prefetch_dir,
    output logic        prefetch_ctx_valid,
    input  logic        prefetch_done,
    input  logic        parked_valid,
    input  notice_seq_t parked_seq,

    output logic         release_valid,
    output cache_index_t release_index,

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
    output logic          stat_cut,
    output count_t        stat_bytes,
    output logic          stat_burst_inc,
    output logic          stat_miss_inc,
    output logic          stat_gap_inc,
    output seq_t          stat_gap_bytes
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
  stored_t fifo_stored;
  beat_t fifo_beat;
  logic [$clog2(LANE_FIFO_BEATS+1)-1:0] fifo_count;
  logic fifo_mid;

  beat_t head_beat;
  logic head_valid;
  logic head_first;
  logic head_take;

  cro_fifo #(
      .WIDTH(STORED_W),
      .DEPTH(LANE_FIFO_BEATS)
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
  logic [SIDE_QUEUES-1:0] side_more;
  logic [SIDE_QUEUES-1:0] side_valid;
  logic [SIDE_QUEUES-1:0] side_pop;
  beat_t [SIDE_QUEUES-1:0] side_beat;
  logic [SIDE_QUEUES-1:0] side_ctx_valid;
  logic side_matched;
  logic side_any_free;
  logic [SIDE_W-1:0] match_queue;
  logic [SIDE_W-1:0] free_queue;
  logic ahead_side;
  logic side_pick_valid;
  logic [SIDE_W-1:0] side_pick;
  logic side_pass;
  logic claim_refused;

  cro_emit_side u_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (side_push_valid),
      .push_queue     (side_push_queue),
      .push_beat      (head_beat),
      .push_ctx_valid (notice_head_ctx_valid),
      .push_ready     (side_push_ready),
      .bind_valid     (side_bind),
      .bind_queue     (side_bind_queue),
      .bind_flow_id   (head_beat.meta.flow_id),
      .bind_dir       (head_beat.meta.dir),
      .bind_present   (look_present),
      .bind_index     (look_index),
      .ahead_flow_id  (fifo_beat.meta.flow_id),
      .ahead_dir      (fifo_beat.meta.dir),
      .head_match     (side_matched),
      .match_queue    (match_queue),
      .any_free       (side_any_free),
      .free_queue     (free_queue),
      .ahead_match    (ahead_side),
      .entry_ready    (entry_ready),
      .refused        (claim_refused),
      .refused_present(claim_present),
      .refused_index  (claim_index),
      .pass           (side_pass),
      .pick_valid     (side_pick_valid),
      .pick           (side_pick),
      .hold           (side_hold),
      .bound          (side_bound),
      .bound_flow_id  (side_flow_id),
      .bound_dir      (side_dir),
      .more           (side_more),
      .out_valid      (side_valid),
      .out_ready      (side_pop),
      .out_beat       (side_beat),
      .out_ctx_valid  (side_ctx_valid)
  );

  // head routing
  route_e route;
  logic [SIDE_W-1:0] route_queue;
  logic head_decide;
  logic head_step_aside;
  logic head_candidate;
  logic head_waited;
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notices_taken;
  notice_seq_t head_seq;

  assign look_flow_id = head_beat.meta.flow_id;
  assign look_dir = head_beat.meta.dir;

  // a new packet at the head joins its side queue, steps aside while its direction waits for a
  // context return, or waits in lane order for its slot read and then for a claim
  assign head_decide = head_valid && head_first && (route == ROUTE_NONE) && notice_head_valid
      && (notices_taken != '0) && !(parked_valid && (parked_seq == head_seq));
  assign head_step_aside = head_decide && !side_matched && look_busy && side_any_free;
  assign head_candidate = head_decide && !side_matched && look_ready;

  // notices the cache has taken, each holding its entry until the packet leaves the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notices_taken <= '0;
      head_seq      <= '0;
      head_waited   <= 1'b0;
    end else begin
      if (notice_pop) begin
        head_seq <= head_seq + notice_seq_t'(1);
      end
      notices_taken <= notices_taken + $bits(
          notices_taken
      )'(prefetch_done) - $bits(
          notices_taken
      )'(notice_pop);
      if (notice_pop) begin
        head_waited <= 1'b0;
      end else if (head_valid && head_first && (route == ROUTE_NONE) && notice_head_valid
          && !side_matched && !look_ready && !look_busy) begin
        head_waited <= 1'b1;
      end
    end
  end

  assign release_valid = notice_pop;
  assign release_index = look_index;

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


  // burst former
  burst_e state;
  logic burst_side;
  logic burst_drain;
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

  logic [1:0] prefer;
  logic pick_main;
  logic pick_side;
  logic pick_drain;
  logic pick_ahead;
  logic drain_candidate;
  logic drain_known;
  cache_index_t drain_index;
  logic claim_room;

  logic outstanding_in_ready;
  logic update_replay_valid;

  assign claim_room = (state == BURST_IDLE) && outstanding_in_ready && !update_replay_valid;

  // the packet behind the head is claimed as the head's burst ends, so back-to-back bursts of
  // different directions leave no idle cycle; only while no side queue or drain is waiting
  logic burst_closing;

  assign ahead_flow_id = fifo_beat.meta.flow_id;
  assign ahead_dir = fifo_beat.meta.dir;

  assign pick_ahead = burst_closing && !burst_side && !burst_drain && fifo_valid && ahead_ready
      && !ahead_side && notice_head_valid && (notices_taken != '0) && outstanding_in_ready
      && !(parked_valid && (parked_seq == head_seq))
      && !side_pick_valid && !drain_candidate
      && ((fifo_beat.meta.flow_id != burst_flow_id) || (fifo_beat.meta.dir != burst_dir));

  // the head, the side queues and the drains take turns at the claim
  assign drain_candidate = drain_valid && (!drain_known || entry_ready[drain_index]);

  always_comb begin
    pick_main  = 1'b0;
    pick_side  = 1'b0;
    pick_drain = 1'b0;
    if (claim_room) begin
      case (prefer)
        2'd1: begin
          pick_side  = side_pick_valid;
          pick_drain = !side_pick_valid && drain_candidate;
          pick_main  = !side_pick_valid && !drain_candidate && head_candidate;
        end
        2'd2: begin
          pick_drain = drain_candidate;
          pick_main  = !drain_candidate && head_candidate;
          pick_side  = !drain_candidate && !head_candidate && side_pick_valid;
        end
        default: begin
          pick_main  = head_candidate;
          pick_side  = !head_candidate && side_pick_valid;
          pick_drain = !head_candidate && !side_pick_valid && drain_candidate;
        end
      endcase
    end
  end

  assign claim_refused = pick_side && !claim_grant;
  assign side_pass = (state == BURST_IDLE) && !claim_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_known <= 1'b0;
    end else if (pick_drain && !claim_grant) begin
      drain_known <= claim_present;
    end else if (drain_pop || claim_grant) begin
      drain_known <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_drain && !claim_grant) begin
      drain_index <= claim_index;
    end
  end

  always_comb begin
    claim_valid     = pick_main || pick_side || pick_drain || pick_ahead;
    claim_flow_id   = head_beat.meta.flow_id;
    claim_dir       = head_beat.meta.dir;
    claim_ctx_valid = notice_head_ctx_valid;
    if (pick_ahead) begin
      claim_flow_id = fifo_beat.meta.flow_id;
      claim_dir     = fifo_beat.meta.dir;
    end
    if (pick_drain) begin
      claim_flow_id   = drain_beat.meta.flow_id;
      claim_dir       = drain_beat.meta.dir;
      claim_ctx_valid = drain_ctx_valid;
    end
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
  logic   cut_waiting;
  logic   contested;

  always_comb begin
    if (burst_drain) begin
      source_beat  = drain_beat;
      source_valid = drain_valid;
    end else if (burst_side) begin
      source_beat  = side_beat[burst_queue];
      source_valid = side_valid[burst_queue];
    end else begin
      source_beat  = head_beat;
      source_valid = head_valid && (route == ROUTE_DIRECT) && (notice_head_valid || !head_first);
    end
  end

  logic o_valid;
  data_t o_data;
  keep_t o_keep;
  logic o_last;
  scan_user_t o_user;

  assign load_ok = !o_valid || scan_tready;
  // a replay-mode burst ends only once the write-back of the one before has left
  assign data_load     = (state == BURST_STREAM) && source_valid && load_ok
      && !(update_replay_valid && burst_mode && end_of_packet && !continue_burst);
  assign beat_bytes = count_t'($countones(source_beat.keep));
  assign end_of_packet = source_beat.last;
  assign stream_end = source_beat.meta.end_of_stream || source_beat.meta.abort;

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
  assign cut_waiting = head_candidate || side_pick_valid;
  assign contested = burst_drain ? cut_waiting : other_source_waiting;
  assign quantum_left = !contested || ((quantum_used + 17'(beat_bytes)) < {1'b0, quantum_bytes});
  assign continue_source = burst_drain ? drain_more :
      burst_side ? side_more[burst_queue] : continue_main;
  assign continue_burst = !stream_end && quantum_left && continue_source;
  assign burst_closing = data_load && end_of_packet && !continue_burst;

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
      state       <= BURST_IDLE;
      burst_side  <= 1'b0;
      burst_drain <= 1'b0;
      prefer      <= '0;
    end else begin
      case (state)
        BURST_IDLE: begin
          if (claim_grant) begin
            state       <= BURST_WAIT;
            burst_side  <= pick_side;
            burst_drain <= pick_drain;
            prefer      <= pick_main ? 2'd1 : pick_side ? 2'd2 : 2'd0;
          end else begin
            // rotate so that no waiting source can hold off the others
            prefer <= (prefer == 2'd2) ? 2'd0 : prefer + 2'd1;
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
          if (burst_closing) begin
            state       <= claim_grant ? BURST_WAIT : BURST_IDLE;
            burst_side  <= 1'b0;
            burst_drain <= 1'b0;
          end
        end
        default: state <= BURST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (claim_grant) begin
      burst_queue <= side_pick;
      burst_flow_id <= claim_flow_id;
      burst_dir <= claim_dir;
      burst_offset  <= pick_drain ? drain_beat.meta.offset :
          pick_side ? side_beat[side_pick].meta.offset :
          pick_ahead ? fifo_beat.meta.offset : head_beat.meta.offset;
      burst_gap     <= pick_drain ? drain_beat.meta.gap :
          pick_side ? side_beat[side_pick].meta.gap :
          pick_ahead ? fifo_beat.meta.gap : head_beat.meta.gap;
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
    if (claim_grant) begin
      quantum_used <= '0;
    end else if (data_load && !quantum_used[16]) begin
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
      if ((pick_main || pick_ahead) && claim_grant) begin
        route <= ROUTE_DIRECT;
      end else if (head_take && head_beat.last) begin
        route <= (data_load && !burst_side && !burst_drain && continue_burst) ? ROUTE_DIRECT :
            ROUTE_NONE;
      end else if (head_take && (route == ROUTE_NONE)) begin
        route       <= ROUTE_SIDE;
        route_queue <= side_push_queue;
      end
    end
  end

  assign head_take = (side_push_valid && side_push_ready) || (data_load && !burst_side && !burst_drain);
  assign drain_pop = data_load && burst_drain;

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

  // replay write-back and context returns
  logic outstanding_valid;
  logic [$clog2(OUTSTANDING+1)-1:0] outstanding_count;
  logic return_pop;

  cro_emit_return u_return (
      .clk                 (clk),
      .rst_n               (rst_n),
      .burst_end           (data_load && end_of_packet && !continue_burst),
      .burst_replay        (burst_mode),
      .burst_index         (burst_index),
      .history             (history_next),
      .history_count       (history_count_next),
      .rsp_valid           (rsp_valid),
      .rsp_mode            (rsp_mode),
      .rsp_index           (rsp_index),
      .ctx_tvalid          (ctx_tvalid),
      .ctx_tready          (ctx_tready),
      .ctx_tdata           (ctx_tdata),
      .update_replay_valid (update_replay_valid),
      .outstanding_in_ready(outstanding_in_ready),
      .outstanding_valid   (outstanding_valid),
      .outstanding_count   (outstanding_count),
      .return_pop          (return_pop),
      .update_valid        (update_valid),
      .update_ready        (update_ready),
      .update_index        (update_index),
      .update_data         (update_data),
      .update_mode         (update_mode),
      .update_count        (update_count)
  );

  // counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_packets <= '0;
      stat_bytes_inc    <= 1'b0;
      stat_cut          <= 1'b0;
      stat_bytes        <= '0;
      stat_burst_inc    <= 1'b0;
      stat_miss_inc     <= 1'b0;
      stat_gap_inc      <= 1'b0;
    end else begin
      if (data_load && end_of_packet && !burst_drain) begin
        delivered_packets <= delivered_packets + 32'd1;
      end
      stat_bytes_inc <= data_load && (beat_bytes != '0);
      stat_cut       <= !burst_drain;
      stat_bytes     <= beat_bytes;
      stat_burst_inc <= claim_grant;
      stat_miss_inc  <= notice_pop && head_waited;
      stat_gap_inc   <= data_load && burst_drain && source_beat.meta.gap;
    end
  end

  // cut-through payload carries no gap length, so only drains count gap bytes
  always_ff @(posedge clk) begin
    stat_gap_bytes <= drain_gap_bytes;
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy counts, the return handshake and the cut keep are read by the checker
  logic unused;
  assign unused = notice_in_ready ^ (^fifo_count) ^ (^notice_count) ^ (^outstanding_count)
      ^ outstanding_valid ^ return_pop ^ (^cut_keep);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
