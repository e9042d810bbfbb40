module cro_seg_decide
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES,
    parameter int SEQ_BITS = SEQ_W
) (
    input  seq_t                               next_seq,
    input  seq_t                               seq,
    input  frame_len_t                         length,
    input  logic       [        SEG_COUNT_W-1:0] count,
    input  seg_entry_t [      ARRAY_ENTRIES-1:0] entries,
    input  logic                               close,
    output decide_t                            decision
);

  typedef logic [SEQ_BITS-1:0] rel_t;

  localparam int BLOCK_SHIFT = 8;
  localparam int ENTRIES = SEGMENTS + 1;
  localparam int LEAF_LIMIT = LEAF_ENTRIES;

  rel_t                                  pkt_start;
  rel_t                                  pkt_stop;
  rel_t       [ENTRIES-1:0]             seg_start;
  rel_t       [ENTRIES-1:0]             rel_stop;
  logic       [ENTRIES-1:0]             present;
  logic       [ENTRIES-1:0]             behind;
  logic       [ENTRIES-1:0]             closed;
  logic       [ENTRIES-1:0]             touched;
  logic       [ENTRIES-1:0]             preceding;
  logic       [ENTRIES-1:0][8:0]        room;
  logic       [ENTRIES-1:0][FRAME_LEN_W-1:0] append_len;
  logic       [ENTRIES-1:0][RESERVE_BLOCKS_W-1:0] append_blocks;
  logic       [ENTRIES-1:0][1:0]        append_leaves;
  logic       [ENTRIES-1:0][6:0]        append_fill;
  logic       [ENTRIES-1:0][6:0]        fill_before;
  logic       [ENTRIES-1:0][5:0]        roots;
  logic       [SEG_INDEX_W-1:0]          first;
  logic       [SEG_INDEX_W-1:0]          last;
  logic                                  touch_any;
  logic       [SEG_COUNT_W-1:0]          holes;
  frame_len_t                            pre_len;
  frame_len_t                            post_len;
  logic       [RESERVE_BLOCKS_W-1:0]     pre_blocks;
  logic       [RESERVE_BLOCKS_W-1:0]     new_blocks;
  logic       [7:0]                      blocks_sum;
  logic       [3:0]                      nodes_sum;
  logic       [6:0]                      roots_sum;
  logic       [8:0]                      items_sum;
  logic       [13:0]                     entry_blocks;
  logic       [21:0]                     entry_length;
  rel_t       [ENTRIES-1:0]             next_start;
  rel_t       [ENTRIES-1:0]             overlap_lo;
  rel_t       [ENTRIES-1:0]             overlap_hi;
  logic                                  pre_pack;
  logic       [ENTRIES-1:0]             merge_pack;
  logic       [ENTRIES-1:0][6:0]        fill_left;

  function automatic rel_t to_rel(seq_t value);
    return rel_t'(value[SEQ_BITS-1:0] - next_seq[SEQ_BITS-1:0]);
  endfunction

  function automatic logic [RESERVE_BLOCKS_W-1:0] blocks_for(frame_len_t bytes);
    return RESERVE_BLOCKS_W'(((FRAME_LEN_W + 1)'(bytes) + (FRAME_LEN_W + 1)'(8'hff)) >> BLOCK_SHIFT);
  endfunction

  // a run of new blocks never needs more than two leaves
  function automatic logic [1:0] leaves_for(logic [RESERVE_BLOCKS_W-1:0] blocks);
    if (blocks == '0) begin
      return 2'd0;
    end
    return (blocks > RESERVE_BLOCKS_W'(unsigned'(LEAF_LIMIT))) ? 2'd2 : 2'd1;
  endfunction

  // packet and segments relative to the in-order point
  assign pkt_start = to_rel(seq);
  assign pkt_stop  = pkt_start + rel_t'(length);

  for (genvar k = 0; k < ENTRIES; k++) begin : g_seg
    if (k + 1 < ENTRIES) begin : g_next
      assign next_start[k] = seg_start[k+1];
    end else begin : g_last
      assign next_start[k] = '0;
    end
    assign present[k] = SEG_COUNT_W'(unsigned'(k)) < count;
    assign behind[k] = to_rel(seg_stop(entries[k]))[SEQ_BITS-1] &&
        (to_rel(seg_stop(entries[k])) != '0);
    assign seg_start[k] = to_rel(entries[k].start)[SEQ_BITS-1] ? '0 : to_rel(entries[k].start);
    assign rel_stop[k] = behind[k] ? '0 : to_rel(seg_stop(entries[k]));
    // a closed segment ends at the in-order point and is passed over like a queued one
    assign closed[k] = close && present[k] && to_rel(seg_stop(entries[k])) == '0;
    assign touched[k] = present[k] && !behind[k] && !closed[k] && seg_start[k] <= pkt_stop &&
        rel_stop[k] >= pkt_start;
    assign overlap_lo[k] = (seg_start[k] > pkt_start) ? seg_start[k] : pkt_start;
    assign overlap_hi[k] = (rel_stop[k] < pkt_stop) ? rel_stop[k] : pkt_stop;
    assign preceding[k] = present[k] && (behind[k] || closed[k] || rel_stop[k] < pkt_start);

    // free room of the tail block, and new blocks of a run appended to this segment
    assign room[k] = 9'(unsigned'(BLOCK_BYTES)) - (9'(entries[k].tail_first) + entries[k].tail_bytes);
    assign append_blocks[k] = (append_len[k] > FRAME_LEN_W'(room[k])) ?
        blocks_for(append_len[k] - FRAME_LEN_W'(room[k])) : '0;
    assign append_leaves[k] = (append_fill[k] > 7'(unsigned'(LEAF_LIMIT))) ?
        ((append_fill[k] > 7'(unsigned'(2 * LEAF_LIMIT))) ? 2'd2 : 2'd1) : 2'd0;
    // the root of the segment ending at the in-order point restarts from its tail leaf
    assign roots[k] = !touched[k] ? '0 : rel_stop[k] == '0 ? 6'd1 :
        6'(entries[k].root_count) - 6'(merge_pack[k]);
  end

  always_comb begin
    first = '0;
    last  = '0;
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      if (touched[k]) begin
        first = SEG_INDEX_W'(unsigned'(k));
      end
    end
    for (int k = 0; k < ENTRIES; k++) begin
      if (touched[k]) begin
        last = SEG_INDEX_W'(unsigned'(k));
      end
    end
  end

  assign touch_any = |touched;

  // holes exclude the draining head segment
  assign holes = count - SEG_COUNT_W'(count != '0 && entries[0].draining);

  // runs of new bytes: preceding the first touched segment, in each hole, after the last
  assign pre_len = (touch_any && seg_start[first] > pkt_start) ?
      FRAME_LEN_W'(seg_start[first] - pkt_start) : '0;
  assign post_len = (touch_any && pkt_stop > rel_stop[last]) ?
      FRAME_LEN_W'(pkt_stop - rel_stop[last]) : '0;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      append_len[k] = '0;
      if (touch_any && SEG_INDEX_W'(unsigned'(k)) >= first && SEG_INDEX_W'(unsigned'(k)) < last) begin
        append_len[k] = FRAME_LEN_W'(next_start[k] - rel_stop[k]);
      end else if (touch_any && SEG_INDEX_W'(unsigned'(k)) == last) begin
        append_len[k] = post_len;
      end
    end
  end

  assign pre_blocks = blocks_for(pre_len);
  assign new_blocks = blocks_for(length);

  // A prepend goes in front of the head leaf's entries, and each merged segment's head leaf goes
  // behind the tail leaf before it, whenever the entries fit in one leaf. The root then gains no
  // leaf, and every two neighbouring leaves of a segment hold more than 31 entries.
  assign pre_pack = pre_len != '0 &&
      7'(pre_blocks) + 7'(entries[first].head_count) <= 7'(unsigned'(LEAF_LIMIT));

  // entries of the tail leaf that a run of appended blocks starts from, and after the run
  always_comb begin
    merge_pack = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      fill_before[k] = 7'(entries[k].tail_count);
    end
    if (pre_pack && entries[first].root_count == leaf_entry_index_t'(1)) begin
      fill_before[first] = 7'(entries[first].tail_count) + 7'(pre_blocks);
    end
    for (int k = 0; k < ENTRIES; k++) begin
      append_fill[k] = fill_before[k] + 7'(append_blocks[k]);
      fill_left[k] = append_fill[k] > 7'(unsigned'(2 * LEAF_LIMIT)) ?
          append_fill[k] - 7'(unsigned'(2 * LEAF_LIMIT)) :
          append_fill[k] > 7'(unsigned'(LEAF_LIMIT)) ?
          append_fill[k] - 7'(unsigned'(LEAF_LIMIT)) : append_fill[k];
      if (k + 1 < ENTRIES && touch_any && SEG_INDEX_W'(unsigned'(k)) >= first &&
          SEG_INDEX_W'(unsigned'(k)) < last) begin
        merge_pack[k+1] = fill_left[k] + 7'(entries[k+1].head_count) <=
            7'(unsigned'(LEAF_LIMIT));
        if (merge_pack[k+1] && entries[k+1].root_count == leaf_entry_index_t'(1)) begin
          fill_before[k+1] = fill_left[k] + 7'(entries[k+1].tail_count);
        end
      end
    end
  end

  // totals
  always_comb begin
    blocks_sum = '0;
    nodes_sum  = '0;
    roots_sum  = '0;
    if (touch_any) begin
      blocks_sum = 8'(pre_blocks);
      nodes_sum  = pre_pack ? '0 : 4'(leaves_for(pre_blocks));
      roots_sum  = pre_pack ? '0 : 7'(leaves_for(pre_blocks));
      for (int k = 0; k < ENTRIES; k++) begin
        blocks_sum = blocks_sum + 8'(append_blocks[k]);
        nodes_sum  = nodes_sum + 4'(append_leaves[k]);
        roots_sum  = roots_sum + 7'(append_leaves[k]) + 7'(roots[k]);
      end
    end else if (length != '0) begin
      blocks_sum = 8'(new_blocks);
      nodes_sum  = 4'(leaves_for(new_blocks)) + 4'd1;
      roots_sum  = 7'(leaves_for(new_blocks));
    end
  end

  // A store may take the segment at the in-order point past its blocks or length field, because
  // its entry keeps every byte a waiting or queued drain will read. The bound uses the packet's
  // own blocks, not the late totals above, and adds one block for every run, each touched
  // segment starting one.
  always_comb begin
    entry_blocks = 14'(new_blocks);
    entry_length = 22'(length);
    for (int k = 0; k < ENTRIES; k++) begin
      if (touched[k]) begin
        entry_blocks = entry_blocks + 14'(entries[k].blocks) + 14'd1;
        entry_length = entry_length + 22'(entries[k].length);
      end
    end
  end

  // items of the plan: writes, leaf and root words, copies, overlaps and the root header
  always_comb begin
    items_sum = 9'(blocks_sum) + 9'(2 * nodes_sum) + 9'd3 * (9'(last) - 9'(first) + 9'd2) + 9'd1;
    for (int k = 0; k < ENTRIES; k++) begin
      items_sum = items_sum + (touched[k] ? 9'd2 : 9'd0);
    end
  end

  always_comb begin
    decision           = '0;
    decision.touched   = '0;
    decision.touched[ENTRIES-1:0] = touched;
    decision.touch_any = touch_any;
    decision.first     = first;
    decision.last      = last;
    decision.insert    = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (preceding[k]) begin
        decision.insert = SEG_COUNT_W'(unsigned'(k + 1));
      end
    end
    decision.pre_len  = pre_len;
    decision.post_len = post_len;
    for (int k = 0; k < ENTRIES; k++) begin
      decision.gap_len[k] = (SEG_INDEX_W'(unsigned'(k)) < last) ? append_len[k] : '0;

      // overlapped bytes of each touched segment, as payload offsets
      if (touched[k] && rel_stop[k] > pkt_start && seg_start[k] < pkt_stop) begin
        decision.overlap_valid[k] = 1'b1;
        decision.overlap_src[k] = (seg_start[k] > pkt_start) ?
            FRAME_LEN_W'(seg_start[k] - pkt_start) : '0;
        decision.overlap_len[k] = FRAME_LEN_W'(overlap_hi[k] - overlap_lo[k]);
      end
    end
    decision.too_long  = blocks_sum > 8'(unsigned'(2 ** RESERVE_BLOCKS_W - 1)) ||
        nodes_sum > 4'(unsigned'(2 ** RESERVE_NODES_W - 1)) || items_sum > 9'(unsigned'(PLAN_ITEMS_MAX));
    decision.blocks    = RESERVE_BLOCKS_W'(blocks_sum);
    decision.nodes     = RESERVE_NODES_W'(nodes_sum);
    // Every byte of a segment that ends at the in-order point lies before it, so no look-up reads
    // its root again. A store that extends it restarts the root listing instead of filling it.
    decision.at_point  = touch_any && rel_stop[first] == '0;
    decision.root_full = roots_sum > 7'(unsigned'(ROOT_ENTRIES));
    decision.entry_full = decision.at_point &&
        (entry_blocks > 14'(unsigned'(2 ** SEG_BLOCKS_W)) ||
         entry_length > 22'(unsigned'(2 ** SEG_LENGTH_W - 1)));
    // in-order bytes that start a segment become its drain and are no hole
    decision.pre_pack   = touch_any && pre_pack;
    decision.merge_pack = '0;
    decision.merge_pack[ENTRIES-1:0] = merge_pack;
    decision.ninth     = !touch_any && (count >= SEG_COUNT_W'(unsigned'(ENTRIES)) ||
        (pkt_start != '0 && holes >= SEG_COUNT_W'(unsigned'(SEGMENTS))));
  end

endmodule
