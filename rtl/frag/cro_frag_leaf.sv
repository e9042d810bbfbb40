module cro_frag_leaf
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  frag_block_t [FRAG_BLOCKS-1:0] blocks,
    input  frame_len_t                    total,
    input  logic        [            7:0] hdr_len,
    input  logic        [            5:0] block_count,
    input  logic        [            2:0] beat,
    input  node_ptr_t                     next,
    output data_t                         leaf_beat
);

  localparam logic [5:0] LEAF_FULL = 6'(unsigned'(LEAF_ENTRIES));

  function automatic logic [NODE_WORD_W-1:0] leaf_word(logic leaf, logic [4:0] word);
    leaf_header_t header;
    leaf_entry_t entry;
    logic [5:0] j;
    logic [5:0] count;
    logic [15:0] stop;
    count = leaf ? block_count - LEAF_FULL : (block_count > LEAF_FULL ? LEAF_FULL : block_count);
    if (word == '0) begin
      header = '0;
      header.count = LEAF_ENTRY_W'(count);
      header.next = next;
      header.next_valid = !leaf && block_count > LEAF_FULL;
      return header;
    end
    j = 6'(word) - 6'd1 + (leaf ? LEAF_FULL : 6'd0);
    entry = '0;
    if (6'(word) <= count) begin
      stop = 16'({j, 8'b0}) + 16'd256;
      if (stop > 16'(total)) begin
        stop = 16'(total);
      end
      entry.block = blocks[j].ptr;
      entry.first = j == '0 ? hdr_len : '0;
      entry.bytes = 9'(stop - 16'({j, 8'b0}) - 16'(entry.first));
      if (leaf) begin
        entry.span_offset = LEAF_SPAN_W'({j - LEAF_FULL, 8'b0});
      end else if (j != '0) begin
        entry.span_offset = LEAF_SPAN_W'(16'({j, 8'b0}) - 16'(hdr_len));
      end
    end
    return entry;
  endfunction

  // beat b of leaf l holds words 8b to 8b + 7, l being bit 2 of beat
  always_comb begin
    for (int w = 0; w < 8; w++) begin
      leaf_beat[NODE_WORD_W*w+:NODE_WORD_W] = leaf_word(beat[2], {beat[1:0], 3'(unsigned'(w))});
    end
  end

endmodule
