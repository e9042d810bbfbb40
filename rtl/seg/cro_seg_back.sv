module cro_seg_back
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // operations from the array pipe
    input  logic                              build_valid,
    input  seg_build_t                        build,
    input  logic       [5:0]                  held,
    output logic                              room,
    // reservations and pointer pops
    output logic                              reserve_valid,
    input  logic                              reserve_ready,
    output logic       [RESERVE_BLOCKS_W-1:0] reserve_blocks,
    output logic       [ RESERVE_NODES_W-1:0] reserve_nodes,
    output logic                              reserve_array,
    output logic                              reserve_quota,
    output logic       [       BLOCK_PTR_W:0] reserve_dir_blocks,
    output flow_id_t                          reserve_flow_id,
    output logic                              reserve_dir,
    output seq_t                              reserve_seq,
    output frame_len_t                        reserve_length,
    input  logic                              grant_valid,
    input  reserve_e                          grant,
    output logic                              block_pop,
    input  block_ptr_t                        block_ptr,
    output logic                              node_pop,
    input  node_ptr_t                         node_ptr,
    output logic                              array_pop,
    input  seg_ptr_t                          array_ptr,
    // plan ring
    output logic                              alloc_valid,
    input  logic                              alloc_ready,
    input  plan_t                             alloc_plan,
    input  plan_seq_t                         alloc_seq,
    input  item_index_t                       alloc_first,
    output logic                              item_valid,
    output plan_item_t                        item,
    output logic                              head_valid,
    output plan_t                             head_plan,
    output plan_head_t                        head,
    output logic                              root_free_valid,
    input  logic                              root_free_ready,
    output plan_seq_t                         root_free_plan,
    output node_ptr_t                         root_free_node,
    // finished stores back into the array pipe
    output logic                              commit_valid,
    output seg_commit_t                       commit,
    input  logic                              commit_ready,
    input  logic                              commit_done
);

  typedef enum logic [4:0] {
    G_IDLE,
    G_ALLOC,
    G_OVERLAP,
    G_NEW_ROOT,
    G_NEW_LEAF,
    G_PRE_LEAF,
    G_PRE_SHIFT,
    G_PRE_BLOCK,
    G_PRE_HEADER,
    G_PRE_ROOT,
    G_RUN,
    G_ROOM,
    G_BLOCK,
    G_LEAF_HEADER,
    G_LEAF_ROOT,
    G_LINK_HEADER,
    G_LINK_ROOT,
    G_LINK_COPY,
    G_PACK_COPY,
    G_PACK_FREE,
    G_PACK_ROOTS,
    G_PACK_ROOT,
    G_FINAL_HEADER,
    G_FINAL_ROOT,
    G_FINAL_COUNT,
    G_HEAD,
    G_COMMIT,
    G_WAIT
  } g_state_e;

  // operations wait for their reservation, which overlaps the building of the one before
  logic           r_done;
  store_outcome_e r_outcome;
  seg_build_t     fifo_head;
  logic           g_idle;

  cro_seg_reserve u_reserve (
      .clk               (clk),
      .rst_n             (rst_n),
      .build_valid       (build_valid),
      .build             (build),
      .held              (held),
      .room              (room),
      .reserve_valid     (reserve_valid),
      .reserve_ready     (reserve_ready),
      .reserve_blocks    (reserve_blocks),
      .reserve_nodes     (reserve_nodes),
      .reserve_array     (reserve_array),
      .reserve_quota     (reserve_quota),
      .reserve_dir_blocks(reserve_dir_blocks),
      .reserve_flow_id   (reserve_flow_id),
      .reserve_dir       (reserve_dir),
      .reserve_seq       (reserve_seq),
      .reserve_length    (reserve_length),
      .grant_valid       (grant_valid),
      .grant             (grant),
      .head_valid        (r_done),
      .head_outcome      (r_outcome),
      .head              (fifo_head),
      .take              (g_idle)
  );

  // plan builder
  g_state_e                     g_state;
  g_state_e                     g_after;
  /* verilator lint_off UNUSEDSIGNAL */
  seg_build_t                   g;
  seg_entry_t                   n;
  seg_entry_t                   lead;
  /* verilator lint_on UNUSEDSIGNAL */
  store_outcome_e               g_outcome;
  seg_ptr_t                     g_array;
  seg_entry_t                   m;
  logic [SEG_INDEX_W:0]         k;
  frame_len_t                   run_left;
  frame_len_t                   src;
  logic                         root_dirty;
  logic                         tail_dirty;
  logic                         tail_moved;
  logic                         g_plan_valid;
  plan_t                        g_plan;
  plan_seq_t                    g_plan_seq;
  item_index_t                  g_first;
  logic [PLAN_ITEMS_W-1:0]      g_items;
  logic                         g_overlap;
  logic [RESERVE_BLOCKS_W-1:0]  g_blocks;
  node_ptr_t                    leaf_next;
  node_ptr_t                    pre_leaf;
  node_ptr_t                    pre_first_leaf;
  leaf_entry_index_t            pre_count;
  logic [LEAF_SPAN_W-1:0]       pre_span;
  seq_t                         pre_start;
  logic [RESERVE_BLOCKS_W-1:0]  pre_left;
  leaf_entry_index_t            pre_limit;
  logic                         pre_head;
  logic [BLOCK_COUNT_W-1:0]     pre_head_bytes;
  seg_entry_t [ARRAY_ENTRIES-1:0] final_entries;
  logic [SEG_COUNT_W-1:0]       final_count;

  logic [RESERVE_BLOCKS_W-1:0]  pre_blocks;
  logic [BLOCK_COUNT_W-1:0]     tail_room;
  logic [BLOCK_COUNT_W-1:0]     take_room;
  logic [BLOCK_COUNT_W-1:0]     take_block;
  logic                         emit;
  plan_item_t                   emit_item;

  assign g_idle = g_state == G_IDLE;
  assign n = g.entries[k[SEG_INDEX_W-1:0]+1'b1];

  // the next segment's head leaf packed into the tail leaf, decided with the reservation
  logic pack;

  assign pack = g.decision.merge_pack[k[SEG_INDEX_W-1:0]+1'b1];

  // the segment a prepend goes in front of, as it was before the store
  assign lead = g.entries[g.decision.first];
  assign pre_blocks = RESERVE_BLOCKS_W'(((FRAME_LEN_W + 1)'(g.decision.pre_len) +
      (FRAME_LEN_W + 1)'(8'hff)) >> 8);
  assign tail_room = BLOCK_COUNT_W'(unsigned'(BLOCK_BYTES)) - (BLOCK_COUNT_W'(m.tail_first) + m.tail_bytes);
  assign take_room = (run_left > FRAME_LEN_W'(tail_room)) ? tail_room : BLOCK_COUNT_W'(run_left);
  assign take_block = (run_left > FRAME_LEN_W'(unsigned'(BLOCK_BYTES))) ? BLOCK_COUNT_W'(unsigned'(BLOCK_BYTES)) :
      BLOCK_COUNT_W'(run_left);

  function automatic logic [NODE_WORD_W-1:0] leaf_header(leaf_entry_index_t count, node_ptr_t next,
                                                         logic next_valid);
    leaf_header_t word;
    word            = '0;
    word.count      = count;
    word.next       = next;
    word.next_valid = next_valid;
    return word;
  endfunction

  function automatic logic [NODE_WORD_W-1:0] root_word(node_ptr_t leaf, seq_t start,
                                                       leaf_entry_index_t count);
    root_entry_t word;
    word       = '0;
    word.leaf  = leaf;
    word.start = start;
    word.count = count;
    return word;
  endfunction

  function automatic plan_item_t word_item(node_ptr_t node, node_word_t index,
                                           logic [NODE_WORD_W-1:0] value);
    plan_item_t result;
    result                 = '0;
    result.kind            = ITEM_WORD;
    result.body.word.node  = node;
    result.body.word.word  = index;
    result.body.word.value = value;
    return result;
  endfunction

  function automatic plan_item_t write_item(node_ptr_t leaf, node_word_t index, block_ptr_t block,
                                            logic [BLOCK_OFFSET_W-1:0] first,
                                            logic [BLOCK_COUNT_W-1:0] bytes,
                                            logic [LEAF_SPAN_W-1:0] span,
                                            logic [BLOCK_OFFSET_W-1:0] offset,
                                            logic [BLOCK_COUNT_W-1:0] count, frame_len_t from);
    plan_item_t result;
    result                               = '0;
    result.kind                          = ITEM_WRITE;
    result.body.write.leaf               = leaf;
    result.body.write.word               = index;
    result.body.write.entry.block        = block;
    result.body.write.entry.first        = first;
    result.body.write.entry.bytes        = bytes;
    result.body.write.entry.span_offset  = span;
    result.body.write.offset             = offset;
    result.body.write.bytes              = count;
    result.body.write.src                = from;
    return result;
  endfunction

  // the items of each step
  always_comb begin
    emit      = 1'b0;
    emit_item = '0;
    block_pop = 1'b0;
    node_pop  = 1'b0;
    array_pop = 1'b0;
    root_free_valid = 1'b0;
    case (g_state)
      G_IDLE: begin
        array_pop = r_done && r_outcome == STORE_DONE && fifo_head.new_array;
      end
      G_OVERLAP: begin
        if (g.decision.overlap_valid[k[SEG_INDEX_W-1:0]]) begin
          emit = 1'b1;
          emit_item.kind = g.op.policy == POLICY_LAST_WINS ? ITEM_OVERWRITE : ITEM_COMPARE;
          emit_item.body.overlap.root  = g.entries[k[SEG_INDEX_W-1:0]].root;
          emit_item.body.overlap.seq   = g.op.seq +
              seq_t'(g.decision.overlap_src[k[SEG_INDEX_W-1:0]]);
          emit_item.body.overlap.bytes = g.decision.overlap_len[k[SEG_INDEX_W-1:0]];
          emit_item.body.overlap.src   = g.decision.overlap_src[k[SEG_INDEX_W-1:0]] + g.trim;
        end
      end
      G_NEW_ROOT, G_NEW_LEAF: begin
        node_pop = 1'b1;
      end
      G_PRE_LEAF: begin
        // word 1 lists the new first leaf, so the old one moves to the tail leaf's word
        node_pop = !g.decision.pre_pack;
        emit     = lead.root_count != leaf_entry_index_t'(1);
        if (g.decision.pre_pack) begin
          emit_item = word_item(m.root, node_word_t'(1),
                                root_word(lead.head_leaf, g.op.seq,
                                          lead.head_count + leaf_entry_index_t'(pre_blocks)));
        end else begin
          emit_item = word_item(m.root, node_word_t'(lead.root_count),
                                root_word(lead.head_leaf, lead.start, lead.head_count));
        end
      end
      G_PRE_SHIFT: begin
        emit                      = 1'b1;
        emit_item.kind            = ITEM_COPY;
        emit_item.body.copy.from  = m.head_leaf;
        emit_item.body.copy.to    = m.head_leaf;
        emit_item.body.copy.at    = node_word_t'(pre_left) + 1'b1;
        emit_item.body.copy.count = m.head_count;
        emit_item.body.copy.span  = LEAF_SPAN_W'(g.decision.pre_len);
        emit_item.body.copy.header = 1'b1;
      end
      G_PRE_BLOCK: begin
        if (pre_left != '0 && pre_count != pre_limit) begin
          block_pop = 1'b1;
          emit      = 1'b1;
          emit_item = write_item(pre_leaf, node_word_t'(pre_count) + 1'b1, block_ptr,
                                 pre_head ? BLOCK_OFFSET_W'(BLOCK_COUNT_W'(unsigned'(BLOCK_BYTES)) - pre_head_bytes) : '0,
                                 pre_head ? pre_head_bytes : BLOCK_COUNT_W'(BLOCK_BYTES),
                                 pre_span,
                                 pre_head ? BLOCK_OFFSET_W'(BLOCK_COUNT_W'(unsigned'(BLOCK_BYTES)) - pre_head_bytes) : '0,
                                 pre_head ? pre_head_bytes : BLOCK_COUNT_W'(BLOCK_BYTES), src);
        end
      end
      G_PRE_HEADER: begin
        emit = 1'b1;
        if (pre_left == '0) begin
          emit_item = word_item(pre_leaf, '0, leaf_header(pre_count, m.head_leaf, 1'b1));
        end else begin
          node_pop  = 1'b1;
          emit_item = word_item(pre_leaf, '0, leaf_header(pre_count, node_ptr, 1'b1));
        end
      end
      G_PRE_ROOT: begin
        emit      = 1'b1;
        emit_item = word_item(m.root, pre_leaf == pre_first_leaf ? node_word_t'(1) :
                              node_word_t'(m.root_count), root_word(pre_leaf, pre_start, pre_count));
      end
      G_RUN: begin
        emit      = tail_moved;
        emit_item = word_item(m.root, node_word_t'(m.root_count),
                              root_word(m.tail_leaf, seg_stop(m) - seq_t'(m.tail_span), m.tail_count));
      end
      G_ROOM: begin
        if (run_left != '0 && tail_room != '0) begin
          emit      = 1'b1;
          emit_item = write_item(m.tail_leaf, node_word_t'(m.tail_count), m.tail_block,
                                 m.tail_first, m.tail_bytes + take_room,
                                 m.tail_span - LEAF_SPAN_W'(m.tail_bytes),
                                 BLOCK_OFFSET_W'(9'(m.tail_first) + m.tail_bytes), take_room,
                                 src);
        end
      end
      G_BLOCK: begin
        if (run_left != '0 && m.tail_count != leaf_entry_index_t'(LEAF_ENTRIES)) begin
          block_pop = 1'b1;
          emit      = 1'b1;
          emit_item = write_item(m.tail_leaf, node_word_t'(m.tail_count) + 1'b1, block_ptr, '0,
                                 take_block, m.tail_span, '0, take_block, src);
        end
      end
      G_LEAF_HEADER: begin
        node_pop  = 1'b1;
        emit      = 1'b1;
        emit_item = word_item(m.tail_leaf, '0, leaf_header(m.tail_count, node_ptr, 1'b1));
      end
      G_LEAF_ROOT, G_LINK_ROOT, G_FINAL_ROOT: begin
        emit      = 1'b1;
        emit_item = word_item(m.root, node_word_t'(m.root_count),
                              root_word(m.tail_leaf, seg_stop(m) - seq_t'(m.tail_span), m.tail_count));
      end
      G_LINK_HEADER: begin
        emit      = !pack;
        emit_item = word_item(m.tail_leaf, '0, leaf_header(m.tail_count, n.head_leaf, 1'b1));
      end
      G_LINK_COPY: begin
        root_free_valid = 1'b1;
        emit            = root_free_ready && !g.decision.at_point;
        emit_item.kind  = ITEM_COPY;
        emit_item.body.copy.from  = n.root;
        emit_item.body.copy.to    = m.root;
        emit_item.body.copy.at    = node_word_t'(m.root_count) + 1'b1;
        emit_item.body.copy.count = n.root_count;
      end
      G_PACK_COPY: begin
        root_free_valid = 1'b1;
        emit            = root_free_ready;
        emit_item.kind  = ITEM_COPY;
        emit_item.body.copy.from  = n.head_leaf;
        emit_item.body.copy.to    = m.tail_leaf;
        emit_item.body.copy.at    = node_word_t'(m.tail_count) + 1'b1;
        emit_item.body.copy.count = n.head_count;
        emit_item.body.copy.span  = m.tail_span;
        emit_item.body.copy.header = 1'b1;
      end
      G_PACK_FREE: begin
        root_free_valid = 1'b1;
      end
      G_PACK_ROOTS: begin
        // the next segment's head leaf entry lands on the tail leaf's word and is then replaced
        emit                      = !g.decision.at_point;
        emit_item.kind            = ITEM_COPY;
        emit_item.body.copy.from  = n.root;
        emit_item.body.copy.to    = m.root;
        emit_item.body.copy.at    = node_word_t'(m.root_count);
        emit_item.body.copy.count = n.root_count;
      end
      G_PACK_ROOT: begin
        emit      = !g.decision.at_point;
        emit_item = word_item(m.root, node_word_t'(m.root_count),
                              root_word(m.tail_leaf, seg_stop(m) - seq_t'(m.tail_span),
                                        m.tail_count + n.head_count));
      end
      G_FINAL_HEADER: begin
        emit      = tail_dirty;
        emit_item = word_item(m.tail_leaf, '0, leaf_header(m.tail_count, '0, 1'b0));
      end
      G_FINAL_COUNT: begin
        emit      = root_dirty;
        emit_item = word_item(m.root, '0, NODE_WORD_W'(m.root_count));
      end
      G_ALLOC, G_HEAD, G_COMMIT, G_WAIT: begin
      end
      default: begin
      end
    endcase
  end

  assign item_valid     = emit;
  assign alloc_valid    = g_state == G_ALLOC;
  assign root_free_plan = g_plan_seq;
  assign root_free_node = g_state == G_PACK_FREE ? n.head_leaf : n.root;

  // first write to a node popped for this plan
  node_ptr_t fresh_root;
  node_ptr_t fresh_leaf;
  logic      fresh_root_valid;
  logic      fresh_leaf_valid;
  node_ptr_t emit_node;
  logic      emit_root;
  logic      emit_leaf;
  logic      emit_fresh;

  always_comb begin
    emit_node = emit_item.body.write.leaf;
    if (emit_item.kind == ITEM_WORD) begin
      emit_node = emit_item.body.word.node;
    end else if (emit_item.kind == ITEM_COPY) begin
      emit_node = emit_item.body.copy.to;
    end
  end

  assign emit_root = emit && emit_item.kind inside {ITEM_WRITE, ITEM_WORD, ITEM_COPY}
      && fresh_root_valid && emit_node == fresh_root;
  assign emit_leaf = emit && emit_item.kind inside {ITEM_WRITE, ITEM_WORD, ITEM_COPY}
      && fresh_leaf_valid && emit_node == fresh_leaf;
  // A copy into a new node closes its window without the flag, because zeros written after the
  // copy would erase the copied words.
  assign emit_fresh = (emit_root || emit_leaf) && emit_item.kind != ITEM_COPY;

  always_comb begin
    item = emit_item;
    if (emit_item.kind == ITEM_WORD) begin
      item.body.word.fresh = emit_fresh;
    end else if (emit_item.kind == ITEM_WRITE) begin
      item.body.write.fresh = emit_fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || g_state == G_IDLE) begin
      fresh_root_valid <= 1'b0;
      fresh_leaf_valid <= 1'b0;
    end else begin
      if (emit_root) begin
        fresh_root_valid <= 1'b0;
      end
      if (emit_leaf) begin
        fresh_leaf_valid <= 1'b0;
      end
      if (node_pop && g_state == G_NEW_ROOT) begin
        fresh_root_valid <= 1'b1;
        fresh_root       <= node_ptr;
      end else if (node_pop) begin
        fresh_leaf_valid <= 1'b1;
        fresh_leaf       <= node_ptr;
      end
    end
  end

  // A running drain reads the leaf chain on its own, so the head segment it drains keeps only its
  // tail leaf after an in-order store, once that leaf starts at or before the in-order point. The
  // blocks of the earlier leaves leave the count, otherwise a long stream would overflow the
  // length and block fields.
  seg_entry_t                   kept;
  logic                         rebase;
  logic [SEG_BLOCKS_W-1:0]      dropped;

  assign rebase = g.decision.at_point && g.decision.first == '0 && g.entries[0].draining &&
      g.header.drain == DRAIN_RUNNING && m.tail_span != '0 &&
      SEG_LENGTH_W'(m.tail_span) < m.length && SEG_BLOCKS_W'(m.tail_count) < m.blocks &&
      !seq_lt(g.header.next_seq, seg_stop(m) - seq_t'(m.tail_span));
  assign dropped = rebase ? m.blocks - SEG_BLOCKS_W'(m.tail_count) : '0;

  always_comb begin
    kept = m;
    if (rebase) begin
      kept.start      = seg_stop(m) - seq_t'(m.tail_span);
      kept.length     = SEG_LENGTH_W'(m.tail_span);
      kept.blocks     = SEG_BLOCKS_W'(m.tail_count);
      kept.head_leaf  = m.tail_leaf;
      kept.head_count = m.tail_count;
      kept.root_count = leaf_entry_index_t'(1);
    end
  end

  // the array after the store: the new segment inserted, or the touched ones merged into one
  always_comb begin
    final_entries = g.entries;
    final_count   = g.header.count;
    if (!g.decision.touch_any) begin
      if (g.decision.insert == '0) begin
        final_entries[0] = m;
      end
      for (int i = 1; i < ARRAY_ENTRIES; i++) begin
        if (SEG_COUNT_W'(unsigned'(i)) > g.decision.insert) begin
          final_entries[i] = g.entries[i-1];
        end else if (SEG_COUNT_W'(unsigned'(i)) == g.decision.insert) begin
          final_entries[i] = m;
        end
      end
      final_count = g.header.count + 1'b1;
    end else begin
      for (int i = 0; i < ARRAY_ENTRIES; i++) begin
        if (SEG_INDEX_W'(unsigned'(i)) == g.decision.first) begin
          final_entries[i] = kept;
        end else if (i > int'(g.decision.first)) begin
          if (i + int'(g.decision.last) - int'(g.decision.first) < ARRAY_ENTRIES) begin
            final_entries[i] = g.entries[i+int'(g.decision.last)-int'(g.decision.first)];
          end else begin
            final_entries[i] = '0;
          end
        end
      end
      final_count = g.header.count - (g.decision.last - g.decision.first);
    end
  end

  // steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_state <= G_IDLE;
    end else begin
      case (g_state)
        G_IDLE: begin
          if (r_done) begin
            if (r_outcome != STORE_DONE || fifo_head.op.length == '0) begin
              g_state <= G_COMMIT;
            end else begin
              g_state <= G_ALLOC;
            end
          end
        end
        G_ALLOC: begin
          if (alloc_ready) begin
            g_state <= g.decision.touch_any ? G_OVERLAP : G_NEW_ROOT;
          end
        end
        G_OVERLAP: begin
          if (k[SEG_INDEX_W-1:0] == g.decision.last) begin
            g_state <= g.decision.pre_len != '0 ? G_PRE_LEAF : G_RUN;
          end
        end
        G_NEW_ROOT: g_state <= G_NEW_LEAF;
        G_NEW_LEAF: g_state <= G_ROOM;
        G_PRE_LEAF: g_state <= g.decision.pre_pack ? G_PRE_SHIFT : G_PRE_BLOCK;
        G_PRE_SHIFT: g_state <= G_PRE_BLOCK;
        G_PRE_BLOCK: begin
          if (g.decision.pre_pack && pre_left == '0) begin
            g_state <= G_RUN;
          end else if (pre_left == '0 || pre_count == pre_limit) begin
            g_state <= G_PRE_HEADER;
          end
        end
        G_PRE_HEADER: g_state <= G_PRE_ROOT;
        G_PRE_ROOT: g_state <= pre_left == '0 ? G_RUN : G_PRE_BLOCK;
        G_RUN: g_state <= G_ROOM;
        G_ROOM: g_state <= G_BLOCK;
        G_BLOCK: begin
          if (run_left == '0) begin
            g_state <= g_after;
          end else if (m.tail_count == leaf_entry_index_t'(LEAF_ENTRIES)) begin
            g_state <= G_LEAF_HEADER;
          end
        end
        G_LEAF_HEADER: g_state <= G_LEAF_ROOT;
        G_LEAF_ROOT: g_state <= G_BLOCK;
        G_LINK_HEADER: g_state <= pack ? G_PACK_COPY : G_LINK_ROOT;
        G_LINK_ROOT: g_state <= G_LINK_COPY;
        G_LINK_COPY: begin
          if (root_free_ready) begin
            g_state <= G_RUN;
          end
        end
        G_PACK_COPY: begin
          if (root_free_ready) begin
            g_state <= G_PACK_FREE;
          end
        end
        G_PACK_FREE: begin
          if (root_free_ready) begin
            g_state <= n.root_count == leaf_entry_index_t'(1) ? G_RUN : G_PACK_ROOTS;
          end
        end
        G_PACK_ROOTS: g_state <= G_PACK_ROOT;
        G_PACK_ROOT: g_state <= G_RUN;
        G_FINAL_HEADER: g_state <= tail_dirty ? G_FINAL_ROOT : G_FINAL_COUNT;
        G_FINAL_ROOT: g_state <= G_FINAL_COUNT;
        G_FINAL_COUNT: g_state <= G_HEAD;
        G_HEAD: g_state <= G_COMMIT;
        G_COMMIT: begin
          if (commit_ready) begin
            g_state <= G_WAIT;
          end
        end
        G_WAIT: begin
          if (commit_done) begin
            g_state <= G_IDLE;
          end
        end
        default: g_state <= G_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      g_items <= g_items + 1'b1;
    end
    if (emit && emit_item.kind inside {ITEM_COMPARE, ITEM_OVERWRITE}) begin
      g_overlap <= 1'b1;
    end
    if (block_pop) begin
      g_blocks <= g_blocks + 1'b1;
    end

    case (g_state)
      G_IDLE: begin
        g            <= fifo_head;
        g_outcome    <= r_outcome;
        g_array      <= fifo_head.new_array ? array_ptr : fifo_head.array;
        g_plan_valid <= 1'b0;
        g_items      <= '0;
        g_overlap    <= 1'b0;
        g_blocks     <= '0;
        root_dirty   <= 1'b0;
        tail_dirty   <= 1'b0;
        tail_moved   <= 1'b0;
        k            <= {1'b0, fifo_head.decision.first};
        m            <= fifo_head.entries[fifo_head.decision.first];
        // the root of a segment at the in-order point lists its tail leaf and later leaves only
        if (fifo_head.decision.at_point) begin
          m.root_count <= leaf_entry_index_t'(1);
        end
      end
      G_ALLOC: begin
        g_plan       <= alloc_plan;
        g_plan_seq   <= alloc_seq;
        g_first      <= alloc_first;
        g_plan_valid <= alloc_ready;
      end
      G_OVERLAP: begin
        if (k[SEG_INDEX_W-1:0] == g.decision.last) begin
          k <= {1'b0, g.decision.first};
        end else begin
          k <= k + 1'b1;
        end
      end
      G_NEW_ROOT: begin
        m                <= '0;
        m.root           <= node_ptr;
        m.root_count     <= leaf_entry_index_t'(1);
        m.start          <= g.op.seq;
        m.tail_bytes     <= BLOCK_COUNT_W'(BLOCK_BYTES);
        root_dirty       <= 1'b1;
      end
      G_NEW_LEAF: begin
        m.head_leaf <= node_ptr;
        m.tail_leaf <= node_ptr;
        tail_dirty  <= 1'b1;
        run_left    <= g.op.length;
        src         <= g.trim;
        g_after     <= G_FINAL_HEADER;
      end
      G_PRE_LEAF: begin
        pre_leaf       <= g.decision.pre_pack ? m.head_leaf : node_ptr;
        pre_first_leaf <= g.decision.pre_pack ? m.head_leaf : node_ptr;
        pre_count      <= '0;
        pre_span       <= '0;
        pre_start      <= g.op.seq;
        pre_left       <= pre_blocks;
        // of two new leaves the first takes what does not fill the second, which then packs
        // against the old head leaf
        pre_limit      <= pre_blocks > RESERVE_BLOCKS_W'(unsigned'(LEAF_ENTRIES)) ?
            leaf_entry_index_t'(pre_blocks - RESERVE_BLOCKS_W'(unsigned'(LEAF_ENTRIES))) :
            leaf_entry_index_t'(LEAF_ENTRIES);
        pre_head       <= 1'b1;
        pre_head_bytes <= g.decision.pre_len[7:0] == '0 ? BLOCK_COUNT_W'(unsigned'(BLOCK_BYTES)) :
            BLOCK_COUNT_W'(g.decision.pre_len[7:0]);
        src            <= g.trim;
      end
      G_PRE_BLOCK: begin
        if (block_pop) begin
          pre_count <= pre_count + 1'b1;
          pre_span  <= pre_span + LEAF_SPAN_W'(emit_item.body.write.bytes);
          src       <= src + FRAME_LEN_W'(emit_item.body.write.bytes);
          pre_left  <= pre_left - 1'b1;
          pre_head  <= 1'b0;
          m.blocks  <= m.blocks + 1'b1;
        end else if (g.decision.pre_pack && pre_left == '0) begin
          m.start      <= g.op.seq;
          m.length     <= m.length + SEG_LENGTH_W'(g.decision.pre_len);
          m.head_count <= m.head_count + pre_count;
          if (m.root_count == leaf_entry_index_t'(1)) begin
            m.tail_count <= m.tail_count + pre_count;
            m.tail_span  <= m.tail_span + LEAF_SPAN_W'(g.decision.pre_len);
            tail_dirty   <= 1'b1;
          end
          root_dirty <= 1'b1;
        end
      end
      G_PRE_HEADER: begin
        leaf_next <= node_ptr;
      end
      G_PRE_ROOT: begin
        m.root_count <= m.root_count + 1'b1;
        root_dirty   <= 1'b1;
        if (pre_leaf == pre_first_leaf) begin
          m.head_count <= pre_count;
        end
        if (pre_left == '0) begin
          m.start     <= g.op.seq;
          m.length    <= m.length + SEG_LENGTH_W'(g.decision.pre_len);
          m.head_leaf <= pre_first_leaf;
          // the tail leaf's entry moves to the new last word of the root
          tail_moved  <= 1'b1;
        end else begin
          pre_leaf  <= leaf_next;
          pre_start <= pre_start + seq_t'(pre_span);
          pre_count <= '0;
          pre_span  <= '0;
          pre_limit <= leaf_entry_index_t'(LEAF_ENTRIES);
        end
      end
      G_RUN: begin
        tail_moved <= 1'b0;
        if (k[SEG_INDEX_W-1:0] < g.decision.last) begin
          run_left <= g.decision.gap_len[k[SEG_INDEX_W-1:0]];
          src      <= FRAME_LEN_W'(seg_stop(g.entries[k[SEG_INDEX_W-1:0]]) - g.op.seq) + g.trim;
          g_after  <= G_LINK_HEADER;
        end else begin
          run_left <= g.decision.post_len;
          src      <= g.op.length - g.decision.post_len + g.trim;
          g_after  <= G_FINAL_HEADER;
        end
      end
      G_ROOM: begin
        if (emit) begin
          m.tail_bytes <= m.tail_bytes + take_room;
          m.tail_span  <= m.tail_span + LEAF_SPAN_W'(take_room);
          m.length     <= m.length + SEG_LENGTH_W'(take_room);
          run_left     <= run_left - FRAME_LEN_W'(take_room);
          src          <= src + FRAME_LEN_W'(take_room);
        end
      end
      G_BLOCK: begin
        if (block_pop) begin
          if (m.root_count == leaf_entry_index_t'(1)) begin
            m.head_count <= m.head_count + 1'b1;
          end
          m.tail_count <= m.tail_count + 1'b1;
          m.tail_span  <= m.tail_span + LEAF_SPAN_W'(take_block);
          m.tail_block <= block_ptr;
          m.tail_first <= '0;
          m.tail_bytes <= take_block;
          m.blocks     <= m.blocks + 1'b1;
          m.length     <= m.length + SEG_LENGTH_W'(take_block);
          run_left     <= run_left - FRAME_LEN_W'(take_block);
          src          <= src + FRAME_LEN_W'(take_block);
          tail_dirty   <= 1'b1;
        end
      end
      G_LEAF_HEADER: begin
        leaf_next <= node_ptr;
      end
      G_LEAF_ROOT: begin
        m.tail_leaf      <= leaf_next;
        m.tail_count     <= '0;
        m.tail_span      <= '0;
        m.root_count     <= m.root_count + 1'b1;
        root_dirty       <= 1'b1;
        tail_dirty       <= 1'b1;
      end
      G_LINK_COPY: begin
        if (root_free_ready) begin
          m.tail_leaf      <= n.tail_leaf;
          m.tail_count     <= n.tail_count;
          m.tail_span      <= n.tail_span;
          m.tail_block     <= n.tail_block;
          m.tail_first     <= n.tail_first;
          m.tail_bytes     <= n.tail_bytes;
          m.root_count     <= g.decision.at_point ? m.root_count : m.root_count + n.root_count;
          m.length         <= SEG_LENGTH_W'(seg_stop(n) - m.start);
          m.blocks         <= m.blocks + n.blocks;
          root_dirty       <= 1'b1;
          tail_dirty       <= 1'b0;
          k                <= k + 1'b1;
        end
      end
      G_PACK_FREE: begin
        if (root_free_ready && n.root_count == leaf_entry_index_t'(1)) begin
          if (m.root_count == leaf_entry_index_t'(1)) begin
            m.head_count <= m.head_count + n.tail_count;
          end
          m.tail_count <= m.tail_count + n.tail_count;
          m.tail_span  <= m.tail_span + n.tail_span;
          m.tail_block <= n.tail_block;
          m.tail_first <= n.tail_first;
          m.tail_bytes <= n.tail_bytes;
          m.length     <= SEG_LENGTH_W'(seg_stop(n) - m.start);
          m.blocks     <= m.blocks + n.blocks;
          root_dirty   <= 1'b1;
          tail_dirty   <= 1'b1;
          k            <= k + 1'b1;
        end
      end
      G_PACK_ROOT: begin
        if (m.root_count == leaf_entry_index_t'(1)) begin
          m.head_count <= m.tail_count + n.head_count;
        end
        m.tail_leaf  <= n.tail_leaf;
        m.tail_count <= n.tail_count;
        m.tail_span  <= n.tail_span;
        m.tail_block <= n.tail_block;
        m.tail_first <= n.tail_first;
        m.tail_bytes <= n.tail_bytes;
        m.root_count <= g.decision.at_point ? m.root_count :
            m.root_count + n.root_count - 1'b1;
        m.length     <= SEG_LENGTH_W'(seg_stop(n) - m.start);
        m.blocks     <= m.blocks + n.blocks;
        root_dirty   <= 1'b1;
        tail_dirty   <= 1'b0;
        k            <= k + 1'b1;
      end
      G_PRE_SHIFT, G_LINK_HEADER, G_LINK_ROOT, G_PACK_COPY, G_PACK_ROOTS,
          G_FINAL_HEADER, G_FINAL_ROOT, G_FINAL_COUNT, G_HEAD, G_COMMIT, G_WAIT: begin
      end
      default: begin
      end
    endcase
  end

  // plan head and commit
  assign head_valid = g_state == G_HEAD;
  assign head_plan  = g_plan;
  always_comb begin
    head             = '0;
    head.flow_id     = g.op.flow_id;
    head.dir         = g.op.dir;
    head.array       = g_array;
    // the store stream still carries the bytes trimmed before the in-order point
    head.seq         = g.op.seq - seq_t'(g.trim);
    head.length      = g.op.length + g.trim;
    head.policy      = g.op.policy;
    head.overlap     = g_overlap;
    head.first       = g_first;
    head.items       = g_items;
    head.after_valid = g.header.last_plan_valid;
    head.after       = g.header.last_plan;
    head.datagram     = g.op.op == SEG_DATAGRAM;
    head.port         = g.op.port;
    head.chain        = chain_leaf(g.op.detail);
    head.chain_blocks = chain_blocks(g.op.detail);
  end

  assign commit_valid = g_state == G_COMMIT;
  always_comb begin
    commit            = '0;
    commit.op         = g.op;
    commit.array      = g_array;
    commit.new_array  = g.new_array;
    commit.outcome    = g_outcome;
    commit.root_full  = g.decision.root_full;
    commit.close_point = g.decision.entry_full;
    commit.entries    = final_entries;
    commit.count      = final_count;
    commit.blocks     = g_blocks;
    commit.dropped    = dropped;
    commit.plan_valid = g_plan_valid;
    commit.plan       = g_plan;
    commit.plan_seq   = g_plan_seq;
    commit.trim       = g.trim;
    if (g.op.length == '0) begin
      commit.entries = g.entries;
      commit.dropped = '0;
      commit.count   = g.header.count;
    end
  end

endmodule
