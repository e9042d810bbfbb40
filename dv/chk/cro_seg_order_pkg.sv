package cro_seg_order_pkg;
  import cro_pkg::*;
  import cro_seg_pkg::*;

  typedef seg_entry_t [ARRAY_ENTRIES-1:0] seg_entries_t;
  typedef logic [SEG_COUNT_W-1:0] seg_count_t;

  // serial order of the low bits of two sequence numbers
  function automatic logic serial_before(seq_t a, seq_t b, int bits);
    seq_t difference;
    difference = a - b;
    return difference[bits-1];
  endfunction

  // offset of a sequence number after the first segment's start, in the low bits only
  function automatic seq_t offset(seq_t value, seq_t first, int bits);
    seq_t difference;
    difference = value - first;
    return bits >= SEQ_W ? difference : difference & ((seq_t'(1) << bits) - 1'b1);
  endfunction

  // Segments sorted, disjoint and non-adjacent, each holding at least one byte. The whole array
  // lies less than half the number space after the first start, so the serial order of any two
  // of its sequence numbers is the order of their offsets. A segment may start where the one
  // before it ends only if it starts at or before point, the in-order point.
  function automatic logic ordered_at(seg_entries_t entries, seg_count_t count, int limit,
                                      int bits, seq_t point);
    logic result;
    seq_t half;
    seq_t stop;
    seq_t start;
    seq_t last_stop;
    half      = seq_t'(1) << (bits - 1);
    result    = int'(count) <= limit;
    last_stop = '0;
    for (int i = 0; i < ARRAY_ENTRIES; i++) begin
      if (i < limit && i < int'(count)) begin
        start = offset(entries[i].start, entries[0].start, bits);
        stop  = offset(seg_stop(entries[i]), entries[0].start, bits);
        result &= seq_t'(entries[i].length) < half && stop < half && start < stop;
        result &= i == 0 || last_stop < start ||
            (last_stop == start && !serial_before(point, entries[i].start, bits));
        last_stop = stop;
      end
    end
    return result;
  endfunction

  // the same with no two segments adjacent
  function automatic logic ordered(seg_entries_t entries, seg_count_t count, int limit, int bits);
    return ordered_at(entries, count, limit, bits, entries[0].start - 1'b1);
  endfunction

  // no node or block is named by two segments, and a root is never a leaf
  function automatic logic owned_once(seg_entries_t entries, seg_count_t count, int limit);
    logic result;
    result = 1'b1;
    for (int i = 0; i < ARRAY_ENTRIES; i++) begin
      if (i < limit && i < int'(count)) begin
        result &= entries[i].root != entries[i].head_leaf;
        result &= entries[i].root != entries[i].tail_leaf;
        for (int j = i + 1; j < ARRAY_ENTRIES; j++) begin
          if (j < limit && j < int'(count)) begin
            result &= entries[i].tail_block != entries[j].tail_block;
            result &= entries[i].root != entries[j].root;
            result &= entries[i].root != entries[j].head_leaf;
            result &= entries[i].root != entries[j].tail_leaf;
            result &= entries[i].head_leaf != entries[j].root;
            result &= entries[i].head_leaf != entries[j].head_leaf;
            result &= entries[i].head_leaf != entries[j].tail_leaf;
            result &= entries[i].tail_leaf != entries[j].root;
            result &= entries[i].tail_leaf != entries[j].head_leaf;
            result &= entries[i].tail_leaf != entries[j].tail_leaf;
          end
        end
      end
    end
    return result;
  endfunction

  function automatic logic names_node(seg_entries_t entries, seg_count_t count, int limit,
                                      node_ptr_t node);
    logic result;
    result = 1'b0;
    for (int i = 0; i < ARRAY_ENTRIES; i++) begin
      if (i < limit && i < int'(count)) begin
        result |= entries[i].root == node || entries[i].head_leaf == node ||
            entries[i].tail_leaf == node;
      end
    end
    return result;
  endfunction

  function automatic logic names_block(seg_entries_t entries, seg_count_t count, int limit,
                                       block_ptr_t block);
    logic result;
    result = 1'b0;
    for (int i = 0; i < ARRAY_ENTRIES; i++) begin
      if (i < limit && i < int'(count)) begin
        result |= entries[i].tail_block == block;
      end
    end
    return result;
  endfunction

endpackage
