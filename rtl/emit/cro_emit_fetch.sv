module cro_emit_fetch
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input mem_addr_t        base_block_pool,
    input mem_addr_t        base_link_table,
    input logic      [15:0] quantum_bytes,

    input  logic        pick_valid,
    input  drain_slot_t pick_slot,
    output logic        pick_take,
    input  logic        others_waiting,

    input  logic [DRAIN_SLOTS-1:0] slot_active,
    output logic [DRAIN_SLOTS-1:0] slot_leaf_ready,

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

  localparam int SPACE_W = DRAIN_RING_W + 1;
  localparam int WORD_W = $clog2(DATA_W / NODE_WORD_W);
  localparam int WORD_SHIFT = $clog2(NODE_WORD_W);

  // turn state
  logic turn_active;
  drain_slot_t turn_slot;
  drain_pos_t pos;
  logic left_ok;
  seq_t left;
  seq_t turn_limit;
  logic limit_is_stop;
  logic turn_ended;
  logic turn_empty;
  logic reread_wait;
  logic [16:0] turn_bytes;

  logic [SPACE_W-1:0] ring_space;
  drain_ring_t ring_alloc;

  node_ptr_t [DRAIN_SLOTS-1:0] slot_leaf;
  logic [DRAIN_SLOTS-1:0] slot_wants;

  always_comb begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      slot_leaf[s]  = slot_pos[s].leaf;
      slot_wants[s] = slot_stop[s] != slot_pos[s].cur;
    end
  end

  // leaves read ahead for every slot, the turn reading its entries from the leaf store
  logic cur_ready;
  leaf_index_t cur_index;
  seq_t cur_limit;
  leaf_header_t cur_header;
  logic next_ready;
  logic advance;
  logic reread;
  logic ram_re;
  leaf_beat_t ram_raddr;
  data_t ram_rdata;
  logic leaf_req_valid;
  logic leaf_req_take;
  mem_addr_t leaf_req_addr;
  mem_tag_t leaf_req_tag;

  cro_emit_leaf u_leaf (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_link_table(base_link_table),
      .slot_active    (slot_active),
      .slot_wants     (slot_wants),
      .slot_leaf      (slot_leaf),
      .slot_stop      (slot_stop),
      .slot_leaf_ready(slot_leaf_ready),
      .turn_slot      (turn_slot),
      .turn_active    (turn_active),
      .cur_ready      (cur_ready),
      .cur_index      (cur_index),
      .cur_limit      (cur_limit),
      .cur_header     (cur_header),
      .next_ready     (next_ready),
      .advance        (advance),
      .reread         (reread),
      .ram_re         (ram_re),
      .ram_raddr      (ram_raddr),
      .ram_rdata      (ram_rdata),
      .req_valid      (leaf_req_valid),
      .req_take       (leaf_req_take),
      .req_addr       (leaf_req_addr),
      .req_tag        (leaf_req_tag),
      .rsp_valid      (rsp_valid),
      .rsp_data       (rsp_data),
      .rsp_tag        (rsp_tag),
      .rsp_last       (rsp_last)
  );

  // the store beat holding the entry under the position
  leaf_beat_t want_beat;
  leaf_beat_t held_beat;
  logic held_valid;
  logic held_ok;

  assign want_beat = {cur_index, pos.word[LEAF_ENTRY_W-1:WORD_W]};
  assign held_ok   = held_valid && (held_beat == want_beat);
  assign ram_re    = turn_active && cur_ready && !held_ok;
  assign ram_raddr = want_beat;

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
  logic [WORD_W+WORD_SHIFT-1:0] word_lsb;

  assign header = cur_header;
  assign word_lsb = {pos.word[WORD_W-1:0], WORD_SHIFT'(0)};
  assign entry = leaf_entry_t'(ram_rdata[word_lsb+:NODE_WORD_W]);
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

  // A turn reads its leaf up to the stop known when the leaf was read, and reads the leaf again
  // if the stop has moved since. A turn that has issued a quantum hands over to a waiting slot.
  logic out_free;
  logic leaf_issue;
  logic at_limit;
  logic end_needed;
  logic stop_turn;
  logic move_leaf;
  logic leaf_free_room;
  logic quantum_done;
  logic yield_turn;
  logic continue_next;
  logic stall_back;
  logic empty_moved;
  logic hand_back;
  logic entry_step;
  logic block_issue;
  logic free_piece;
  logic skip_entry;
  logic end_piece;

  logic block_held;
  mem_addr_t block_addr;
  mem_beats_t block_beats;
  mem_tag_t block_tag;

  // A leaf read goes to the port straight from the leaf store's request register, and block
  // reads wait while one is pending, so that the leaf chain loses no cycle here.
  assign out_free = !block_held || req_ready;
  assign leaf_issue = leaf_req_valid && !block_held && req_ready;
  assign leaf_req_take = leaf_issue;
  assign leaf_free_room = !leaf_free_valid || leaf_free_ready;

  assign req_valid = rst_n && (block_held || leaf_req_valid);
  assign req_addr = block_held ? block_addr : leaf_req_addr;
  assign req_beats = block_held ? block_beats : mem_beats_t'(BLOCK_BEATS - 1);
  assign req_tag = block_held ? block_tag : leaf_req_tag;

  assign quantum_done = (turn_bytes >= {1'b0, quantum_bytes}) && others_waiting;
  assign run = turn_active && left_ok && (left != '0) && !turn_empty && cur_ready;
  assign at_limit = turn_active && left_ok && (left == '0);
  assign end_needed = (slot_end_of_stream[turn_slot] || slot_abort[turn_slot]) && !turn_ended;
  assign stop_turn = at_limit && limit_is_stop && (!end_needed || piece_ready);
  assign reread = at_limit && !limit_is_stop && !turn_empty;
  assign empty_moved = at_limit && !limit_is_stop && turn_empty;
  assign end_piece = stop_turn && end_needed;
  assign move_leaf = run && leaf_done;
  assign yield_turn = run && !leaf_done && quantum_done;
  assign continue_next = move_leaf && header.next_valid && next_ready && !quantum_done
      && leaf_free_room;
  // a turn whose leaf was not read ahead gives way rather than hold the engine
  assign stall_back = turn_active && !left_ok && !turn_empty && !cur_ready && !reread_wait;
  assign hand_back = stop_turn || empty_moved || yield_turn || stall_back
      || (move_leaf && !continue_next && (!header.next_valid || leaf_free_room));

  assign entry_step = run && !leaf_done && held_ok && !quantum_done;
  assign block_issue = entry_step && !exhausted && out_free && !leaf_req_valid && piece_ready
      && (ring_space >= SPACE_W'(beat_span) + SPACE_W'(unsigned'(1)));
  assign free_piece = entry_step && exhausted && drop_tail && piece_ready;
  assign skip_entry = entry_step && exhausted && (!drop_tail || piece_ready);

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

  // a turn starts when the engine is idle
  logic start_turn;

  assign start_turn = !turn_active && pick_valid;
  assign pick_take  = start_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_active <= 1'b0;
      left_ok     <= 1'b0;
      reread_wait <= 1'b0;
      held_valid  <= 1'b0;
    end else begin
      if (hand_back) begin
        turn_active <= 1'b0;
        left_ok     <= 1'b0;
        reread_wait <= 1'b0;
      end else if (continue_next || reread) begin
        left_ok     <= 1'b0;
        reread_wait <= reread;
      end else if (turn_active && !left_ok && (cur_ready || turn_empty)) begin
        left_ok     <= 1'b1;
        reread_wait <= 1'b0;
      end

      if (start_turn) begin
        turn_active <= 1'b1;
        left_ok     <= 1'b0;
      end

      // the held beat is good only while its leaf stays in place
      if (hand_back || continue_next || reread || !turn_active) begin
        held_valid <= 1'b0;
      end else if (ram_re) begin
        held_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_re) begin
      held_beat <= want_beat;
    end
  end

  assign limit_is_stop = turn_limit == slot_stop[turn_slot];

  logic limit_behind;
  seq_t limit_distance;

  assign limit_distance = cur_limit - pos.cur;
  assign limit_behind   = limit_distance[SEQ_W-1];

  always_ff @(posedge clk) begin
    if (start_turn) begin
      turn_slot  <= pick_slot;
      pos        <= slot_pos[pick_slot];
      turn_ended <= slot_ended[pick_slot];
      turn_empty <= slot_stop[pick_slot] == slot_pos[pick_slot].cur;
      turn_bytes <= '0;
    end else if (turn_active && !left_ok && (cur_ready || turn_empty)) begin
      // a leaf read ahead before an extension may have a limit behind the position, and is
      // then read again with the current stop
      left       <= (turn_empty || limit_behind) ? '0 : cur_limit - pos.cur;
      turn_limit <= turn_empty ? pos.cur : cur_limit;
    end else if (block_issue) begin
      pos.cur <= pos.cur + seq_t'(take);
      pos.gap <= 1'b0;
      left    <= left - seq_t'(take);
      if (!turn_bytes[16]) begin
        turn_bytes <= turn_bytes + 17'(take);
      end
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

  // a leaf is freed once its slot has moved past it, and its store buffer with it
  logic leaf_left;

  assign leaf_left = continue_next || (hand_back && move_leaf && header.next_valid);
  assign advance   = leaf_left;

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

  // block reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_held <= 1'b0;
    end else if (out_free) begin
      block_held <= block_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (block_issue) begin
      block_addr  <= base_block_pool + mem_addr_t'({entry.block, first_beat, 6'h00});
      block_beats <= beat_span;
      block_tag   <= mem_tag_t'(ring_alloc);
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
