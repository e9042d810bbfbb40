module cro_emit_fetch
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input mem_addr_t base_block_pool,
    input mem_addr_t base_link_table,

    input  logic        pick_valid,
    input  drain_slot_t pick_slot,
    output logic        pick_take,

    input drain_pos_t [DRAIN_SLOTS-1:0] slot_pos,
    input seq_t       [DRAIN_SLOTS-1:0] slot_stop,
    input logic       [DRAIN_SLOTS-1:0] slot_end_of_stream,
    input logic       [DRAIN_SLOTS-1:0] slot_abort,
    input logic       [DRAIN_SLOTS-1:0] slot_ended,

    output logic        back_valid,
    output drain_slot_t back_slot,
    output drain_pos_t  back_pos,
    output logic        back_issued,

    output logic   piece_valid,
    input  logic   piece_ready,
    output piece_t piece,
    input  logic   ring_release,

    output logic      leaf_free_valid,
    input  logic      leaf_free_ready,
    output node_ptr_t leaf_free_ptr,

    output logic       req_valid,
    input  logic       req_ready,
    output mem_addr_t  req_addr,
    output mem_beats_t req_beats,
    output mem_tag_t   req_tag,
    input  logic       rsp_valid,
    input  data_t      rsp_data,
    input  mem_tag_t   rsp_tag,
    input  logic       rsp_last
);

  localparam int BUFFERS = 2;
  localparam int WORDS_PER_BEAT = DATA_W / NODE_WORD_W;
  localparam int SPACE_W = DRAIN_RING_W + 1;

  typedef enum logic [1:0] {
    LEAF_EMPTY   = 2'd0,
    LEAF_ISSUE   = 2'd1,
    LEAF_READING = 2'd2,
    LEAF_READY   = 2'd3
  } leaf_state_e;

  typedef logic [LEAF_GEN_W-1:0] leaf_gen_t;

  // leaf buffers, one for the running turn and one read ahead
  leaf_state_e [BUFFERS-1:0] leaf_state;
  leaf_gen_t [BUFFERS-1:0] leaf_gen;
  node_ptr_t [BUFFERS-1:0] leaf_ptr;
  drain_slot_t [BUFFERS-1:0] leaf_slot;
  seq_t [BUFFERS-1:0] leaf_limit;
  leaf_header_t [BUFFERS-1:0] leaf_header;
  logic [NODE_WORD_W-1:0] leaf_words[BUFFERS][NODE_WORDS];

  // turn state
  logic turn_active;
  drain_slot_t turn_slot;
  logic turn_buffer;
  drain_pos_t pos;
  logic left_ok;
  seq_t left;
  seq_t turn_limit;
  logic limit_is_stop;
  logic turn_ended;

  logic next_valid;
  logic next_same;
  drain_slot_t next_slot;

  logic [SPACE_W-1:0] ring_space;
  drain_ring_t ring_alloc;

  // leaf responses
  logic [1:0] rsp_beat;
  logic rsp_buffer;
  logic rsp_match;

  assign rsp_buffer = rsp_tag[0];
  assign rsp_match = rsp_valid && (rsp_tag[MEM_TAG_W-1-:LEAF_TAG_W] == LEAF_TAG)
      && (leaf_state[rsp_buffer] == LEAF_READING) && (rsp_tag[LEAF_GEN_W:1] == leaf_gen[rsp_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_beat <= '0;
    end else if (rsp_valid) begin
      rsp_beat <= rsp_last ? '0 : rsp_beat + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_match) begin
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        leaf_words[rsp_buffer][{rsp_beat, 3'(w)}] <= rsp_data[w*NODE_WORD_W+:NODE_WORD_W];
      end
      if (rsp_beat == '0) begin
        leaf_header[rsp_buffer] <= leaf_header_t'(rsp_data[NODE_WORD_W-1:0]);
      end
    end
  end

  // the entry under the position
  leaf_entry_t entry;
  leaf_header_t header;
  logic run;
  logic leaf_done;
  block_bytes_t remaining;
  block_bytes_t take;
  logic reaches;
  block_bytes_t start_byte;
  logic [7:0] end_byte;
  logic [1:0] first_beat;
  logic [1:0] beat_span;
  logic exhausted;
  logic drop_tail;

  assign header = leaf_header[turn_buffer];
  assign entry = leaf_entry_t'(leaf_words[turn_buffer][pos.word]);
  assign leaf_done = (pos.word > header.count) || (pos.word == '0);
  assign remaining = entry.bytes - pos.skip;
  assign reaches = (left[SEQ_W-1:9] == '0) && (left[8:0] <= remaining);
  assign take = reaches ? left[8:0] : remaining;
  assign start_byte = block_bytes_t'(entry.first) + pos.skip;
  assign end_byte = 8'(start_byte + take - block_bytes_t'(1));
  assign first_beat = start_byte[7:6];
  assign beat_span = end_byte[7:6] - first_beat;
  assign exhausted = remaining == '0;
  assign drop_tail = pos.tail_kept && (pos.tail_block == entry.block);

  // a turn reads its leaf up to the stop known when the leaf was read, then reads the leaf
  // again if the stop has moved since
  logic out_free;
  logic leaf_issue;
  logic leaf_issue_buffer;
  logic at_limit;
  logic end_needed;
  logic stop_turn;
  logic reread;
  logic move_leaf;
  logic leaf_free_room;
  logic continue_next;
  logic hand_back;
  logic block_issue;
  logic free_piece;
  logic skip_entry;
  logic end_piece;

  logic req_held;

  assign out_free = !req_held || req_ready;
  assign req_valid = rst_n && req_held;
  assign leaf_free_room = !leaf_free_valid || leaf_free_ready;

  always_comb begin
    leaf_issue = 1'b0;
    leaf_issue_buffer = 1'b0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (leaf_state[b] == LEAF_ISSUE) begin
        leaf_issue = out_free;
        leaf_issue_buffer = 1'(unsigned'(b));
      end
    end
  end

  assign run = turn_active && left_ok && (left != '0) && (leaf_state[turn_buffer] == LEAF_READY);
  assign at_limit = turn_active && left_ok && (left == '0);
  assign end_needed = (slot_end_of_stream[turn_slot] || slot_abort[turn_slot]) && !turn_ended;
  assign stop_turn = at_limit && limit_is_stop && (!end_needed || piece_ready);
  assign reread = at_limit && !limit_is_stop;
  assign end_piece = stop_turn && end_needed;
  assign move_leaf = run && leaf_done;
  assign continue_next = move_leaf && header.next_valid && next_valid && next_same
      && leaf_free_room;
  assign hand_back = stop_turn || (move_leaf && !continue_next && (!header.next_valid
      || leaf_free_room));

  assign block_issue = run && !leaf_done && !exhausted && out_free && !leaf_issue && piece_ready
      && (ring_space >= SPACE_W'(beat_span) + SPACE_W'(unsigned'(1)));
  assign free_piece = run && !leaf_done && exhausted && drop_tail && piece_ready;
  assign skip_entry = run && !leaf_done && exhausted && (!drop_tail || piece_ready);

  assign piece_valid = block_issue || free_piece || end_piece;

  always_comb begin
    piece = '{
        kind: PIECE_DATA,
        slot: turn_slot,
        beats: beat_span,
        first: start_byte[5:0],
        last: {1'b0, end_byte[5:0]} + 7'd1,
        offset: pos.cur + pos.delta,
        gap: pos.gap,
        reaches_stop: reaches,
        end_of_stream: reaches && limit_is_stop && slot_end_of_stream[turn_slot],
        aborted:
        reaches
        &&
        limit_is_stop
        && !
        slot_end_of_stream[turn_slot]
        &&
        slot_abort[turn_slot],
        free: !reaches,
        block: entry.block
    };
    if (free_piece) begin
      piece.kind = PIECE_FREE;
      piece.reaches_stop = 1'b0;
      piece.end_of_stream = 1'b0;
      piece.aborted = 1'b0;
      piece.free = 1'b1;
    end else if (end_piece) begin
      piece.kind = PIECE_END;
      piece.beats = '0;
      piece.first = '0;
      piece.last = '0;
      piece.reaches_stop = 1'b1;
      piece.end_of_stream = slot_end_of_stream[turn_slot];
      piece.aborted = !slot_end_of_stream[turn_slot] && slot_abort[turn_slot];
      piece.free = 1'b0;
    end
  end

  // slots are taken for a turn when idle, or read ahead while a turn runs
  logic free_buffer;
  drain_slot_t start_slot;
  logic start_turn;
  logic take_now;
  logic take_ahead;
  logic ahead_same;
  logic ahead_room;

  assign free_buffer = !turn_buffer;
  assign start_slot = next_valid ? next_slot : pick_slot;
  assign take_now = pick_valid && !next_valid && !turn_active;
  assign start_turn = !turn_active && (next_valid || pick_valid);
  assign ahead_room = turn_active && !next_valid && !hand_back && left_ok
      && (leaf_state[turn_buffer] == LEAF_READY) && (leaf_state[free_buffer] == LEAF_EMPTY);
  assign take_ahead = pick_valid && ahead_room;
  assign ahead_same = !pick_valid && ahead_room && header.next_valid && (left != '0);
  assign pick_take = take_now || take_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_active <= 1'b0;
      turn_buffer <= 1'b0;
      left_ok     <= 1'b0;
      next_valid  <= 1'b0;
      next_same   <= 1'b0;
    end else begin
      if (hand_back) begin
        turn_active <= 1'b0;
        left_ok     <= 1'b0;
        if (next_same) begin
          next_valid <= 1'b0;
        end
      end else if (continue_next) begin
        turn_buffer <= !turn_buffer;
        left_ok     <= 1'b0;
        next_valid  <= 1'b0;
      end else if (reread) begin
        left_ok <= 1'b0;
      end else if (turn_active && !left_ok && (leaf_state[turn_buffer] == LEAF_READY)) begin
        left_ok <= 1'b1;
      end

      if (start_turn) begin
        turn_active <= 1'b1;
        left_ok     <= 1'b0;
        if (next_valid) begin
          turn_buffer <= free_buffer;
          next_valid  <= 1'b0;
        end
      end

      if (take_ahead || ahead_same) begin
        next_valid <= 1'b1;
        next_same  <= ahead_same;
      end
    end
  end

  assign limit_is_stop = turn_limit == slot_stop[turn_slot];

  // A leaf read ahead while the stop was still behind the position holds nothing past that
  // stop, so the turn finds it used up and reads it again.
  seq_t limit_left;

  assign limit_left = leaf_limit[turn_buffer] - pos.cur;

  always_ff @(posedge clk) begin
    if (start_turn) begin
      turn_slot  <= start_slot;
      pos        <= slot_pos[start_slot];
      turn_ended <= slot_ended[start_slot];
    end else if (turn_active && !left_ok && (leaf_state[turn_buffer] == LEAF_READY)) begin
      left       <= limit_left[SEQ_W-1] ? '0 : limit_left;
      turn_limit <= leaf_limit[turn_buffer];
    end else if (block_issue) begin
      pos.cur <= pos.cur + seq_t'(take);
      pos.gap <= 1'b0;
      left    <= left - seq_t'(take);
      if (reaches) begin
        pos.skip       <= pos.skip + take;
        pos.tail_kept  <= 1'b1;
        pos.tail_block <= entry.block;
      end else begin
        pos.word <= pos.word + leaf_entry_index_t'(1);
        pos.skip <= '0;
        if (drop_tail) begin
          pos.tail_kept <= 1'b0;
        end
      end
      if (reaches && limit_is_stop && (slot_end_of_stream[turn_slot] || slot_abort[turn_slot]))
      begin
        turn_ended <= 1'b1;
      end
    end else if (skip_entry) begin
      pos.word <= pos.word + leaf_entry_index_t'(1);
      pos.skip <= '0;
      if (drop_tail) begin
        pos.tail_kept <= 1'b0;
      end
    end else if (continue_next) begin
      pos.leaf <= header.next;
      pos.word <= leaf_entry_index_t'(1);
      pos.skip <= '0;
    end
    if (take_ahead || ahead_same) begin
      next_slot <= take_ahead ? pick_slot : turn_slot;
    end
  end

  // hand a slot back with its new position
  always_comb begin
    back_valid  = hand_back;
    back_slot   = turn_slot;
    back_pos    = pos;
    back_issued = stop_turn;
    if (move_leaf && header.next_valid) begin
      back_pos.leaf = header.next;
      back_pos.word = leaf_entry_index_t'(1);
      back_pos.skip = '0;
    end
  end

  // a leaf is freed once its slot has moved past it
  logic leaf_left;

  assign leaf_left = continue_next || (hand_back && move_leaf && header.next_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_free_valid <= 1'b0;
    end else if (leaf_left) begin
      leaf_free_valid <= 1'b1;
    end else if (leaf_free_ready) begin
      leaf_free_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_left) begin
      leaf_free_ptr <= pos.leaf;
    end
  end

  // leaf buffer states
  seq_t start_left;

  assign start_left = slot_stop[start_slot] - slot_pos[start_slot].cur;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        leaf_state[b] <= LEAF_EMPTY;
        leaf_gen[b]   <= '0;
      end
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (leaf_issue && (leaf_issue_buffer == 1'(unsigned'(b)))) begin
          leaf_state[b] <= LEAF_READING;
          leaf_gen[b]   <= leaf_gen[b] + leaf_gen_t'(1);
        end else if (rsp_match && rsp_last && (rsp_buffer == 1'(unsigned'(b)))) begin
          leaf_state[b] <= LEAF_READY;
        end
      end

      if (hand_back) begin
        leaf_state[turn_buffer] <= LEAF_EMPTY;
        if (next_valid && next_same) begin
          leaf_state[free_buffer] <= LEAF_EMPTY;
        end
      end
      if (continue_next) begin
        leaf_state[turn_buffer] <= LEAF_EMPTY;
      end
      if (reread) begin
        leaf_state[turn_buffer] <= LEAF_ISSUE;
      end

      // a turn with bytes to read starts with its leaf, one with none only checks its stop
      if (take_now) begin
        leaf_state[turn_buffer] <= (start_left != '0) ? LEAF_ISSUE : LEAF_READY;
      end
      if (take_ahead || ahead_same) begin
        leaf_state[free_buffer] <= LEAF_ISSUE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_now) begin
      leaf_ptr[turn_buffer]   <= slot_pos[pick_slot].leaf;
      leaf_slot[turn_buffer]  <= pick_slot;
      leaf_limit[turn_buffer] <= slot_pos[pick_slot].cur;
    end
    if (take_ahead) begin
      leaf_ptr[free_buffer]  <= slot_pos[pick_slot].leaf;
      leaf_slot[free_buffer] <= pick_slot;
    end else if (ahead_same) begin
      leaf_ptr[free_buffer]  <= header.next;
      leaf_slot[free_buffer] <= turn_slot;
    end
    if (reread) begin
      leaf_ptr[turn_buffer] <= pos.leaf;
    end
    if (leaf_issue) begin
      leaf_limit[leaf_issue_buffer] <= slot_stop[leaf_slot[leaf_issue_buffer]];
    end
  end

  // read requests, leaves first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held <= 1'b0;
    end else if (out_free) begin
      req_held <= leaf_issue || block_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_issue) begin
      req_addr  <= base_link_table + mem_addr_t'({leaf_ptr[leaf_issue_buffer], 8'h00});
      req_beats <= mem_beats_t'(BLOCK_BEATS - 1);
      req_tag   <= {LEAF_TAG, leaf_gen[leaf_issue_buffer] + leaf_gen_t'(1), leaf_issue_buffer};
    end else if (block_issue) begin
      req_addr  <= base_block_pool + mem_addr_t'({entry.block, first_beat, 6'h00});
      req_beats <= beat_span;
      req_tag   <= mem_tag_t'(ring_alloc);
    end
  end

  // ring space is taken at issue and returned as the lane reads each beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_space <= SPACE_W'(DRAIN_RING_BEATS);
      ring_alloc <= '0;
    end else begin
      ring_space <= ring_space + SPACE_W'(ring_release)
          - (block_issue ? SPACE_W'(beat_span) + SPACE_W'(unsigned'(1)) : '0);
      if (block_issue) begin
        ring_alloc <= ring_add(ring_alloc, {1'b0, beat_span} + 3'd1);
      end
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // spare header and entry bits, and the span offset that a drain does not need
  logic unused;
  assign unused = (^header.spare) ^ (^entry.spare) ^ (^entry.span_offset);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
