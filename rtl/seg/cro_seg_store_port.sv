module cro_seg_store_port
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_store_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  mem_addr_t                       base_block_pool,
    input  mem_addr_t                       base_link_table,
           cro_pay_if.sink                  store,
    // datagram plans of this port, and the chain blocks and leaves they free
    input  logic                            gram_valid,
    output logic                            gram_ready,
    input  gram_job_t                       gram_job,
    output logic                            free_valid,
    input  logic                            free_ready,
    output free_kind_e                      free_kind,
    output block_ptr_t                      free_ptr,
    // plan table, shared with the other port
    output logic                            head_valid,
    input  logic                            head_ready,
    output plan_t                           head_plan,
    input  logic                            head_rsp_valid,
    input  plan_head_t                      head_rsp,
    output logic                            item_valid,
    input  logic                            item_ready,
    output item_index_t                     item_index,
    input  logic                            item_rsp_valid,
    input  plan_item_t                      item_rsp,
    output logic                            issued_valid,
    input  logic                            issued_ready,
    output plan_t                           issued_plan,
    input  logic                [PLANS-1:0] plan_issued,
    input  plan_seq_t                       plan_oldest,
    // retransmission differences
    output logic                            event_valid,
    input  logic                            event_ready,
    output event_t                          event_data,
           cro_mem_rd_if.client             rd,
           cro_mem_wr_if.client             wr
);

  typedef enum logic [1:0] {
    H_IDLE,
    H_READ,
    H_WAIT
  } head_state_e;

  typedef enum logic [1:0] {
    P_IDLE,
    P_WAIT,
    P_RUN
  } plan_state_e;

  typedef enum logic [4:0] {
    E_IDLE,
    E_CLEAR,
    E_WRITE,
    E_ENTRY,
    E_WORD,
    E_COPY_READ,
    E_COPY_WAIT,
    E_COPY_WRITE,
    E_ROOT_READ,
    E_ROOT_WAIT,
    E_ROOT_SCAN,
    E_ROOT_GROUP,
    E_ROOT_FIND,
    E_LEAF_READ,
    E_LEAF_WAIT,
    E_LEAF_FIND,
    E_BLOCKS
  } exec_state_e;

  // payload buffer
  logic                           packet_valid;
  logic                           packet_ready;
  plan_t                          packet_plan;
  buffer_ptr_t                    packet_base;
  packet_beats_t                  packet_beats;
  logic                           release_valid;
  packet_beats_t                  release_beats;
  logic                           read_valid;
  buffer_ptr_t                    read_base;
  src_addr_t                      read_addr;
  data_t                          read_data;

  // datagram loader
  logic                           gram_pending;
  plan_t                          gram_pending_plan;
  logic                           order_hold;
  logic                           gram_hold;
  logic                           gram_granted;
  logic          [BUFFER_PTR_W:0] gram_space;
  logic                           gram_write;
  data_t                          gram_data;
  logic                           gram_push;
  logic                           gram_push_ready;
  plan_t                          gram_plan;
  packet_beats_t                  gram_beats;
  logic                           gram_read_valid;
  logic                           gram_read_ready;
  mem_addr_t                      gram_read_addr;
  mem_beats_t                     gram_read_beats;

  // the store engine's own reads
  logic                           walk_read_valid;
  mem_addr_t                      walk_read_addr;
  mem_beats_t                     walk_read_beats;
  mem_tag_t                       walk_read_tag;

  cro_seg_store_buffer u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .store          (store),
      .order_hold     (order_hold),
      .gram_hold      (gram_hold),
      .gram_granted   (gram_granted),
      .gram_space     (gram_space),
      .gram_write     (gram_write),
      .gram_data      (gram_data),
      .gram_push      (gram_push),
      .gram_push_ready(gram_push_ready),
      .gram_plan      (gram_plan),
      .gram_beats     (gram_beats),
      .packet_valid   (packet_valid),
      .packet_ready   (packet_ready),
      .packet_plan    (packet_plan),
      .packet_base    (packet_base),
      .packet_beats   (packet_beats),
      .release_valid  (release_valid),
      .release_beats  (release_beats),
      .read_valid     (read_valid),
      .read_base      (read_base),
      .read_addr      (read_addr),
      .read_data      (read_data)
  );

  // plans between head read and report, oldest first
  store_slot_t                                    current;
  logic                                           slots_full;
  logic                                           slots_queued;
  buffer_ptr_t                                    current_base;
  logic              [                 PLANS-1:0] mine;

  head_state_e                                    h_state;
  plan_state_e                                    p_state;
  exec_state_e                                    e_state;
  plan_head_t                                     head;

  // items fetched ahead of execution
  plan_item_t                                     item_queue     [2];
  logic              [                       1:0] item_count;
  logic                                           item_pending;
  logic              [          PLAN_ITEMS_W-1:0] items_asked;
  logic              [          PLAN_ITEMS_W-1:0] items_done;
  plan_item_t                                     item;
  logic                                           item_pop;

  // beats of the item stage
  logic                                           x_issue;
  logic                                           x_ram;
  mem_addr_t                                      x_addr;
  keep_t                                          x_strb;
  data_t                                          x_data;
  src_addr_t                                      x_src;
  logic                                           x1_valid;
  logic                                           x1_ram;
  store_write_t                                   x1_write;
  logic                                           r0_valid;
  logic              [                       6:0] write_room;

  // write queue
  logic                                           wq_push;
  store_write_t                                   wq_in;
  logic                                           wq_valid;
  store_write_t                                   wq_out;
  logic                                           wq_ready;
  logic              [$clog2(STORE_WRITES+1)-1:0] wq_count;

  // walk
  node_data_t                                     root_data;
  node_data_t                                     leaf_data;
  logic              [                       1:0] node_beat;
  logic                                           node_done;
  logic                                           node_to_leaf;
  seq_t                                           walk_seq;
  frame_len_t                                     walk_src;
  logic              [                      15:0] walk_left;
  leaf_entry_index_t                              root_index;
  seq_t                                           leaf_start;
  logic              [                      15:0] walk_low;
  logic              [                      15:0] walk_high;
  logic              [                      15:0] walk_take;
  logic              [            LEAF_ENTRIES:1] walk_mask;
  logic                                           walk_overwrite;

  // word views of the node buffers
  typedef leaf_entry_t [NODE_WORDS-1:0] leaf_words_t;
  typedef root_entry_t [NODE_WORDS-1:0] root_words_t;

  // leaf entries copied behind others in a leaf start later in its span
  function automatic node_data_t moved(node_data_t words, logic [LEAF_SPAN_W-1:0] span);
    leaf_words_t entries;
    entries = leaf_words_t'(words);
    for (int w = 0; w < NODE_WORDS; w++) begin
      entries[w].span_offset = entries[w].span_offset + span;
    end
    return node_data_t'(entries);
  endfunction

  leaf_words_t leaf_words;
  root_words_t root_words;

  assign leaf_words = leaf_words_t'(leaf_data);
  assign root_words = root_words_t'(root_data);

  // an overlap item starts
  logic                    overlap_start;

  // leaf of the next overlapped byte
  logic                    root_found;
  leaf_entry_index_t       best_index;

  // node beat waiting to be merged
  logic                    take;
  logic                    node_merge;
  logic                    pend_valid;
  store_slot_t             pend_slot;
  mem_addr_t               pend_addr;
  keep_t                   pend_strb;
  data_t                   pend_data;
  logic                    plan_end;
  logic                    dispatch_other;

  // write beats of the current item
  logic              [4:0] copy_word;
  logic              [1:0] beat;
  logic              [1:0] beat_last;

  // node and line of a word or write item
  typedef struct packed {
    logic       fresh;
    node_ptr_t  node;
    logic [1:0] line;
  } node_target_t;

  function automatic node_target_t node_target(plan_item_t queued);
    node_target_t result;
    if (queued.kind == ITEM_WORD) begin
      result.fresh = queued.body.word.fresh;
      result.node  = queued.body.word.node;
      result.line  = queued.body.word.word[4:3];
    end else begin
      result.fresh = queued.body.write.fresh;
      result.node  = queued.body.write.leaf;
      result.line  = queued.body.write.word[4:3];
    end
    return result;
  endfunction

  // lines of a fresh node besides the one its first word is merged into
  node_target_t            target;
  logic                    fresh;
  node_ptr_t               fresh_node;
  logic              [1:0] fresh_line;
  logic              [1:0] clear_beat;
  logic                    clear_last;
  logic                    follow_fresh;

  assign item = item_queue[0];

  // waits

  logic after_done;
  logic go;

  logic copy_ok;

  assign after_done = plan_done(head.after, plan_oldest, plan_issued);

  // a copy reads a root that the direction's previous plan may still be writing from this port
  assign copy_ok = !head.after_valid || after_done;
  assign go = !head.after_valid || after_done || (!head.overlap && mine[head.after[PLAN_W-1:0]]);

  // head stage: plan heads of whole packets, ahead of the run stage
  assign head_valid = h_state == H_READ;
  assign head_plan = packet_plan;
  assign packet_ready = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_state <= H_IDLE;
    end else begin
      case (h_state)
        H_IDLE: begin
          if (packet_valid && !slots_full) begin
            h_state <= H_READ;
          end
        end
        H_READ: begin
          if (head_ready) begin
            h_state <= H_WAIT;
          end
        end
        H_WAIT: begin
          if (head_rsp_valid) begin
            h_state <= H_IDLE;
          end
        end
        default: h_state <= H_IDLE;
      endcase
    end
  end

  assign overlap_start = e_state == E_IDLE && p_state == P_RUN && item_count != '0
      && (item.kind == ITEM_COMPARE || item.kind == ITEM_OVERWRITE);

  // run stage: one plan at a time, once its wait is over
  logic        run_done;
  logic        begin_plan;
  store_slot_t next_slot;

  assign run_done   = p_state == P_RUN && items_done == head.items && e_state == E_IDLE;
  assign begin_plan = (p_state == P_IDLE || run_done) && slots_queued;
  assign next_slot  = run_done ? current + 1'b1 : current;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_state <= P_IDLE;
      current <= '0;
    end else begin
      current <= next_slot;
      case (p_state)
        P_IDLE: begin
          if (begin_plan) begin
            p_state <= P_WAIT;
          end
        end
        P_WAIT: begin
          if (go) begin
            p_state <= P_RUN;
          end
        end
        P_RUN: begin
          if (run_done) begin
            p_state <= begin_plan ? P_WAIT : P_IDLE;
          end
        end
        default: p_state <= P_IDLE;
      endcase
    end
  end

  // item fetch, two ahead
  assign item_valid = (p_state == P_WAIT || p_state == P_RUN) && items_asked != head.items
      && (item_count + 2'(item_pending)) < 2'd2;
  assign item_index = head.first + item_index_t'(items_asked);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_count   <= '0;
      item_pending <= 1'b0;
      items_asked  <= '0;
      items_done   <= '0;
    end else begin
      if (begin_plan) begin
        items_asked <= '0;
        items_done  <= '0;
      end else begin
        if (item_valid && item_ready) begin
          items_asked <= items_asked + 1'b1;
        end
        if (item_pop) begin
          items_done <= items_done + 1'b1;
        end
      end
      item_pending <= item_valid && item_ready;
      item_count   <= item_count + 2'(item_rsp_valid && item_pending) - 2'(item_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (item_pop) begin
      item_queue[0] <= item_queue[1];
    end
    if (item_rsp_valid && item_pending) begin
      if (item_pop ? item_count == 2'd1 : item_count == 2'd0) begin
        item_queue[0] <= item_rsp;
      end else begin
        item_queue[1] <= item_rsp;
      end
    end
  end

  // item execution

  logic                             x_ok;
  item_write_t                      write_body;
  item_word_t                       word_body;
  item_copy_t                       copy_body;
  item_overlap_t                    overlap_body;
  logic          [             9:0] write_end;
  logic                             reading_free;
  logic          [STORE_READ_W-1:0] reading_next;
  logic          [LEAF_ENTRY_W-1:0] entry_next;
  leaf_entry_t                      entry;
  logic          [            15:0] entry_low;
  logic          [            15:0] entry_high;
  logic          [             8:0] block_low;
  logic          [             8:0] block_high;
  logic          [             1:0] block_beat0;
  logic          [             1:0] block_beat1;
  logic                             read_ok;
  logic                             block_read;
  leaf_header_t                     leaf_header;
  root_entry_t                      root_pick;
  logic          [            15:0] leaf_end;

  // a write or word item that is already queued follows without an idle cycle
  logic                             follow;

  assign follow = item_count == 2'd2
      && (item_queue[1].kind == ITEM_WRITE || item_queue[1].kind == ITEM_WORD);
  assign follow_fresh = node_target(item_queue[1]).fresh;

  assign target     = node_target(item);
  assign fresh      = target.fresh;
  assign fresh_node = target.node;
  assign fresh_line = target.line;
  assign clear_last = clear_beat == 2'd3 && (x_ok || clear_beat == fresh_line);

  assign write_body = item.body.write;
  assign word_body = item.body.word;
  assign copy_body = item.body.copy;
  assign overlap_body = item.body.overlap;
  assign write_end = 10'(write_body.offset) + 10'(write_body.bytes) - 10'd1;
  assign x_ok = !r0_valid && write_room != '0;

  always_comb begin
    entry_next = '0;
    for (int k = LEAF_ENTRIES; k >= 1; k--) begin
      if (walk_mask[k]) begin
        entry_next = LEAF_ENTRY_W'(unsigned'(k));
      end
    end
  end

  // the next block of the leaf that holds overlapped bytes
  assign entry = leaf_words[entry_next];
  assign entry_low = walk_low > 16'(entry.span_offset) ? walk_low : 16'(entry.span_offset);
  assign entry_high  = walk_high < 16'(entry.span_offset) + 16'(entry.bytes) ?
      walk_high : 16'(entry.span_offset) + 16'(entry.bytes);
  assign block_low = 9'(entry.first) + 9'(entry_low - 16'(entry.span_offset));
  assign block_high = 9'(entry.first) + 9'(entry_high - 16'(entry.span_offset));
  assign block_beat0 = block_low[7:6];
  assign block_beat1 = 2'((block_high - 9'd1) >> 6);
  assign read_ok     = reading_free && (!walk_overwrite
      || write_room >= 7'(block_beat1) - 7'(block_beat0) + 7'd1);
  assign block_read = e_state == E_BLOCKS && walk_mask != '0 && read_ok;

  assign leaf_header = leaf_header_t'(leaf_data[NODE_WORD_W-1:0]);

  always_comb begin
    leaf_end = '0;
    for (int k = 1; k <= LEAF_ENTRIES; k++) begin
      if (LEAF_ENTRY_W'(unsigned'(k)) == leaf_header.count) begin
        leaf_end = 16'(leaf_words[k].span_offset) + 16'(leaf_words[k].bytes);
      end
    end
  end

  always_comb begin
    root_pick = root_entry_t'(root_data[NODE_WORD_W+:NODE_WORD_W]);
    for (int i = 1; i <= ROOT_ENTRIES; i++) begin
      if (LEAF_ENTRY_W'(unsigned'(i)) == root_index) begin
        root_pick = root_words[i];
      end
    end
  end

  // one node read or block read at a time
  always_comb begin
    walk_read_valid = 1'b0;
    walk_read_addr  = '0;
    walk_read_beats = mem_beats_t'(BLOCK_BEATS - 1);
    walk_read_tag   = TAG_NODE;
    case (e_state)
      E_COPY_READ: begin
        walk_read_valid = copy_ok;
        walk_read_addr  = node_addr(base_link_table, copy_body.from, 2'd0);
      end
      E_ROOT_READ: begin
        walk_read_valid = 1'b1;
        walk_read_addr  = node_addr(base_link_table, overlap_body.root, 2'd0);
      end
      E_LEAF_READ: begin
        walk_read_valid = 1'b1;
        walk_read_addr  = node_addr(base_link_table, root_pick.leaf, 2'd0);
      end
      E_BLOCKS: begin
        walk_read_valid = walk_mask != '0 && read_ok;
        walk_read_addr  = block_addr(base_block_pool, entry.block, block_beat0);
        walk_read_beats = mem_beats_t'(block_beat1 - block_beat0);
        walk_read_tag   = MEM_TAG_W'(reading_next);
      end
      E_IDLE, E_CLEAR, E_WRITE, E_ENTRY, E_WORD, E_COPY_WAIT, E_COPY_WRITE, E_ROOT_WAIT, E_ROOT_SCAN,
      E_ROOT_GROUP, E_ROOT_FIND, E_LEAF_WAIT, E_LEAF_FIND: begin
      end
      default: begin
      end
    endcase
  end

  // the walk reads first, a datagram's chain reads take the cycles it leaves
  assign rd.req_valid    = walk_read_valid || gram_read_valid;
  assign rd.req_addr     = walk_read_valid ? walk_read_addr : gram_read_addr;
  assign rd.req_beats    = walk_read_valid ? walk_read_beats : gram_read_beats;
  assign rd.req_tag      = walk_read_valid ? walk_read_tag : TAG_GRAM;
  assign gram_read_ready = rd.req_ready && !walk_read_valid;

  cro_seg_store_gram u_gram (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_block_pool(base_block_pool),
      .base_link_table(base_link_table),
      .job_valid      (gram_valid),
      .job_ready      (gram_ready),
      .job            (gram_job),
      .pending        (gram_pending),
      .pending_plan   (gram_pending_plan),
      .plan_issued    (plan_issued),
      .plan_oldest    (plan_oldest),
      .hold           (gram_hold),
      .granted        (gram_granted),
      .space          (gram_space),
      .write_valid    (gram_write),
      .write_data     (gram_data),
      .push_valid     (gram_push),
      .push_ready     (gram_push_ready),
      .push_plan      (gram_plan),
      .push_beats     (gram_beats),
      .read_valid     (gram_read_valid),
      .read_ready     (gram_read_ready),
      .read_addr      (gram_read_addr),
      .read_beats     (gram_read_beats),
      .rsp_valid      (rd.rsp_valid && rd.rsp_tag == TAG_GRAM),
      .rsp_data       (rd.rsp_data),
      .rsp_last       (rd.rsp_last),
      .free_valid     (free_valid),
      .free_ready     (free_ready),
      .free_kind      (free_kind),
      .free_ptr       (free_ptr)
  );

  // The plans of a port must reach its buffer in creation order, but a datagram's payload is
  // read from its chain long after its plan was made. A packet whose plan is younger than the
  // port's oldest waiting datagram is therefore held at its first beat until the datagram is in.
  // Both plans are live, so their distances from plan_oldest order them.
  plan_t order_rank;
  plan_t packet_rank;

  assign order_rank  = gram_pending_plan - plan_oldest[PLAN_W-1:0];
  assign packet_rank = store.meta.plan - plan_oldest[PLAN_W-1:0];
  assign order_hold  = gram_pending && packet_rank > order_rank;

  // a pending node beat goes out under the plan that wrote it
  store_slot_t x_slot;

  assign x_slot = e_state inside {E_IDLE, E_ENTRY, E_WORD} ? pend_slot : current;

  // one beat of the current item into stage x
  always_comb begin
    x_issue   = 1'b0;
    x_ram     = 1'b0;
    x_addr    = '0;
    x_strb    = '0;
    x_data    = '0;
    x_src     = '0;
    copy_word = '0;
    case (e_state)
      E_CLEAR: begin
        x_issue = x_ok && clear_beat != fresh_line;
        x_addr  = node_addr(base_link_table, fresh_node, clear_beat);
        x_strb  = '1;
      end
      E_WRITE: begin
        x_issue = x_ok;
        x_ram = 1'b1;
        x_addr = block_addr(base_block_pool, write_body.entry.block, beat);
        x_strb = byte_mask(9'(write_body.offset), write_end[8:0] + 9'd1, beat);
        x_src   = src_addr_t'(write_body.src) + src_addr_t'({beat, 6'b000000})
            - src_addr_t'(write_body.offset);
      end
      E_IDLE: begin
        x_issue = pend_valid && x_ok && (plan_end || dispatch_other || pend_slot != current
            || p_state != P_RUN);
        x_addr = pend_addr;
        x_strb = pend_strb;
        x_data = pend_data;
      end
      E_ENTRY: begin
        x_issue = x_ok;
        x_addr  = pend_addr;
        x_strb  = pend_strb;
        x_data  = pend_data;
      end
      E_WORD: begin
        x_issue = !node_merge && x_ok;
        x_addr  = pend_addr;
        x_strb  = pend_strb;
        x_data  = pend_data;
      end
      E_COPY_WRITE: begin
        x_addr = node_addr(base_link_table, copy_body.to, beat);
        for (int w = 0; w < 8; w++) begin
          copy_word = {beat, 3'(unsigned'(w))};
          x_strb[8*w+:8] = {8{(copy_word >= copy_body.at
              && {1'b0, copy_word} < {1'b0, copy_body.at} + {1'b0, copy_body.count})
              || (copy_word == '0 && copy_body.header)}};
        end
        x_data  = leaf_data[{beat, 9'd0}+:DATA_W];
        x_issue = x_ok && x_strb != '0;
      end
      E_COPY_READ, E_COPY_WAIT, E_ROOT_READ, E_ROOT_WAIT, E_ROOT_SCAN, E_ROOT_GROUP, E_ROOT_FIND,
      E_LEAF_READ, E_LEAF_WAIT, E_LEAF_FIND, E_BLOCKS: begin
      end
      default: begin
      end
    endcase
  end

  assign item_pop = (e_state == E_WRITE && x_ok && beat == beat_last && node_merge)
      || (e_state == E_ENTRY && x_ok) || (e_state == E_WORD && (node_merge || x_ok))
      || (e_state == E_COPY_WRITE && (x_ok || x_strb == '0) && beat == 2'd3)
      || (e_state == E_BLOCKS && walk_mask == '0
          && (walk_left == walk_take || walk_take == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_state <= E_IDLE;
    end else begin
      case (e_state)
        E_IDLE: begin
          if (p_state == P_RUN && item_count != '0 && (!pend_valid || !dispatch_other)) begin
            case (item.kind)
              ITEM_WRITE: e_state <= fresh ? E_CLEAR : E_WRITE;
              ITEM_WORD: e_state <= fresh ? E_CLEAR : E_WORD;
              ITEM_COPY: e_state <= E_COPY_READ;
              ITEM_COMPARE, ITEM_OVERWRITE: e_state <= E_ROOT_READ;
              default: e_state <= E_IDLE;
            endcase
          end
        end
        E_CLEAR: begin
          if (clear_last) begin
            e_state <= item.kind == ITEM_WRITE ? E_WRITE : E_WORD;
          end
        end
        E_WRITE, E_ENTRY, E_WORD: begin
          if (item_pop) begin
            if (!follow) begin
              e_state <= E_IDLE;
            end else if (follow_fresh) begin
              e_state <= E_CLEAR;
            end else begin
              e_state <= item_queue[1].kind == ITEM_WRITE ? E_WRITE : E_WORD;
            end
          end else if (e_state == E_WRITE && x_ok && beat == beat_last) begin
            e_state <= E_ENTRY;
          end
        end
        E_COPY_READ: begin
          if (copy_ok && rd.req_ready) begin
            e_state <= E_COPY_WAIT;
          end
        end
        E_COPY_WAIT: begin
          if (node_done) begin
            e_state <= E_COPY_WRITE;
          end
        end
        E_COPY_WRITE: begin
          if (item_pop) begin
            e_state <= E_IDLE;
          end
        end
        E_ROOT_READ: begin
          if (rd.req_ready) begin
            e_state <= E_ROOT_WAIT;
          end
        end
        E_ROOT_WAIT: begin
          if (node_done) begin
            e_state <= E_ROOT_SCAN;
          end
        end
        E_ROOT_SCAN: begin
          e_state <= E_ROOT_GROUP;
        end
        E_ROOT_GROUP: begin
          e_state <= E_ROOT_FIND;
        end
        E_ROOT_FIND: begin
          e_state <= root_found ? E_LEAF_READ : E_BLOCKS;
        end
        E_LEAF_READ: begin
          if (rd.req_ready) begin
            e_state <= E_LEAF_WAIT;
          end
        end
        E_LEAF_WAIT: begin
          if (node_done) begin
            e_state <= E_LEAF_FIND;
          end
        end
        E_LEAF_FIND: begin
          e_state <= E_BLOCKS;
        end
        E_BLOCKS: begin
          if (item_pop) begin
            e_state <= E_IDLE;
          end else if (walk_mask == '0) begin
            e_state <= E_ROOT_SCAN;
          end
        end
        default: e_state <= E_IDLE;
      endcase
    end
  end

  // Leaf entries and node words are held in one pending beat and merged while they fall in the
  // same 64-byte line, so the entries of consecutive blocks take one write between them.
  mem_addr_t node_new_addr;
  keep_t     node_new_strb;
  data_t     node_new_data;
  logic      node_load;

  always_comb begin
    if (e_state == E_WORD) begin
      node_new_addr = node_addr(base_link_table, word_body.node, word_body.word[4:3]);
      node_new_strb = word_strb(word_body.word[2:0]);
      node_new_data = word_data(word_body.value, word_body.word[2:0]);
    end else begin
      node_new_addr = node_addr(base_link_table, write_body.leaf, write_body.word[4:3]);
      node_new_strb = word_strb(write_body.word[2:0]);
      node_new_data = word_data(write_body.entry, write_body.word[2:0]);
    end
    if (fresh) begin
      node_new_strb = '1;
    end
  end

  assign node_merge = !pend_valid || (pend_addr == node_new_addr && pend_slot == current);
  assign node_load = item_pop && e_state inside {E_WRITE, E_ENTRY, E_WORD};
  assign plan_end = p_state == P_RUN && items_done == head.items;
  assign dispatch_other = p_state == P_RUN && item_count != '0
      && item.kind != ITEM_WRITE && item.kind != ITEM_WORD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (node_load) begin
      pend_valid <= 1'b1;
    end else if (e_state == E_IDLE && x_issue) begin
      pend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (node_load) begin
      pend_slot <= current;
      pend_addr <= node_new_addr;
      if (node_merge) begin
        pend_strb <= pend_valid ? pend_strb | node_new_strb : node_new_strb;
        pend_data <= (pend_data & ~strb_bits(node_new_strb)) | node_new_data;
      end else begin
        pend_strb <= node_new_strb;
        pend_data <= node_new_data;
      end
    end
  end

  // beat counters of write and copy items
  item_write_t follow_body;
  logic [9:0] follow_end;

  assign follow_body = item_queue[1].body.write;
  assign follow_end  = 10'(follow_body.offset) + 10'(follow_body.bytes) - 10'd1;

  always_ff @(posedge clk) begin
    if (e_state == E_IDLE) begin
      beat      <= item.kind == ITEM_WRITE ? item.body.write.offset[7:6] : 2'd0;
      beat_last <= write_end[7:6];
    end else if (item_pop && follow && e_state inside {E_WRITE, E_ENTRY, E_WORD}) begin
      beat      <= follow_body.offset[7:6];
      beat_last <= follow_end[7:6];
    end else if (e_state == E_WRITE && x_ok) begin
      beat <= beat + 1'b1;
    end else if (e_state == E_COPY_WRITE && (x_ok || x_strb == '0)) begin
      beat <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_beat <= '0;
    end else if (e_state != E_CLEAR) begin
      clear_beat <= '0;
    end else if (x_ok || clear_beat == fresh_line) begin
      clear_beat <= clear_beat + 1'b1;
    end
  end

  // node reads: root and leaf of a walk, the root a copy reads from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_beat <= '0;
      node_done <= 1'b0;
    end else begin
      node_done <= 1'b0;
      if (rd.rsp_valid && rd.rsp_tag == TAG_NODE) begin
        node_beat <= rd.rsp_last ? 2'd0 : node_beat + 1'b1;
        node_done <= rd.rsp_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rsp_valid && rd.rsp_tag == TAG_NODE) begin
      if (node_to_leaf) begin
        leaf_data[{node_beat, 9'd0}+:DATA_W] <= rd.rsp_data;
      end else begin
        root_data[{node_beat, 9'd0}+:DATA_W] <= rd.rsp_data;
      end
    end
    if (e_state == E_COPY_WAIT && node_done) begin
      leaf_data <= moved(root_data << {copy_body.at - 1'b1, 6'b000000}, copy_body.span);
      if (copy_body.header) begin
        leaf_data[NODE_WORD_W-1:0] <= {root_data[NODE_WORD_W-1:LEAF_ENTRY_W],
                                       copy_body.at - 1'b1 + copy_body.count};
      end
    end
  end

  // walk registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_to_leaf <= 1'b0;
    end else begin
      if (e_state == E_IDLE) begin
        node_to_leaf <= 1'b0;
      end else if (e_state == E_ROOT_FIND) begin
        node_to_leaf <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    case (e_state)
      E_IDLE: begin
        walk_seq       <= overlap_body.seq;
        walk_src       <= overlap_body.src;
        walk_left      <= 16'(overlap_body.bytes);
        walk_overwrite <= item.kind == ITEM_OVERWRITE;
      end
      E_ROOT_FIND: begin
        root_index <= best_index;
        if (!root_found) begin
          walk_mask <= '0;
          walk_take <= '0;
        end
      end
      E_LEAF_READ: begin
        leaf_start <= root_pick.start;
      end
      E_LEAF_WAIT: begin
        walk_low  <= 16'(walk_seq - leaf_start);
        walk_high <= 16'(walk_seq - leaf_start) + walk_left;
      end
      E_LEAF_FIND: begin
        walk_take <= (walk_high < leaf_end ? walk_high : leaf_end) - walk_low;
        for (int k = 1; k <= LEAF_ENTRIES; k++) begin
          walk_mask[k] <= LEAF_ENTRY_W'(unsigned'(k)) <= leaf_header.count
              && 16'(leaf_words[k].span_offset) < walk_high
              && 16'(leaf_words[k].span_offset)
                 + 16'(leaf_words[k].bytes) > walk_low;
        end
      end
      E_BLOCKS: begin
        if (block_read && rd.req_ready) begin
          walk_mask[entry_next] <= 1'b0;
        end
        if (walk_mask == '0) begin
          walk_seq  <= walk_seq + seq_t'(walk_take);
          walk_src  <= walk_src + frame_len_t'(walk_take);
          walk_left <= walk_left - walk_take;
        end
      end
      E_CLEAR, E_WRITE, E_ENTRY, E_WORD, E_COPY_READ, E_COPY_WAIT, E_COPY_WRITE, E_ROOT_READ,
      E_ROOT_WAIT, E_ROOT_SCAN, E_ROOT_GROUP: begin
      end
      default: begin
      end
    endcase
  end

  // leaf of the next overlapped byte
  cro_seg_store_root u_root (
      .clk      (clk),
      .root_data(root_data),
      .seq      (walk_seq),
      .scan     (e_state == E_ROOT_SCAN),
      .group    (e_state == E_ROOT_GROUP),
      .found    (root_found),
      .best     (best_index)
  );

  // block reads of the walk and their returns
  read_context_t issue_context;
  store_write_t  return_write;
  logic          return_write_valid;
  logic          return_differ;
  store_slot_t   return_differ_slot;
  logic          return_done;
  store_slot_t   return_done_slot;
  buffer_ptr_t   return_base;
  src_addr_t     return_addr;

  always_comb begin
    issue_context.slot = current;
    issue_context.overwrite = walk_overwrite;
    issue_context.block = entry.block;
    issue_context.low = block_low;
    issue_context.high = block_high;
    issue_context.delta     = src_addr_t'(walk_src) - src_addr_t'(walk_low)
        + src_addr_t'(entry.span_offset) - src_addr_t'(entry.first);
    issue_context.base = current_base;
  end

  cro_seg_store_return u_return (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_block_pool(base_block_pool),
      .issue_valid    (block_read),
      .issue_ready    (rd.req_ready),
      .issue_context  (issue_context),
      .issue_beat     (block_beat0),
      .free           (reading_free),
      .tag            (reading_next),
      .rsp_valid      (rd.rsp_valid && rd.rsp_tag != TAG_GRAM),
      .rsp_tag        (rd.rsp_tag),
      .rsp_data       (rd.rsp_data),
      .rsp_last       (rd.rsp_last),
      .active         (r0_valid),
      .read_base      (return_base),
      .read_addr      (return_addr),
      .read_data      (read_data),
      .write_valid    (return_write_valid),
      .write          (return_write),
      .differ         (return_differ),
      .differ_slot    (return_differ_slot),
      .done           (return_done),
      .done_slot      (return_done_slot)
  );

  // payload reads, block returns first
  assign read_valid = r0_valid || (x_issue && x_ram);
  assign read_base  = r0_valid ? return_base : current_base;
  assign read_addr  = r0_valid ? return_addr : x_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid <= 1'b0;
    end else begin
      x1_valid <= x_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (x_issue) begin
      x1_ram        <= x_ram;
      x1_write.slot <= x_slot;
      x1_write.addr <= x_addr;
      x1_write.strb <= x_strb;
      x1_write.data <= x_data;
    end
  end

  // write queue to cro_mem, fed by the item stage and the block returns, never both at once
  always_comb begin
    wq_push = x1_valid || return_write_valid;
    wq_in   = x1_valid ? x1_write : return_write;
    if (x1_valid && x1_ram) begin
      wq_in.data = read_data;
    end
  end

  cro_fifo #(
      .WIDTH(STORE_WRITE_W),
      .DEPTH(STORE_WRITES)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wr.req_ready),
      .out_data (wq_out),
      .count    (wq_count)
  );

  assign wr.req_valid = wq_valid;
  assign wr.req_addr  = wq_out.addr;
  assign wr.req_data  = wq_out.data;
  assign wr.req_strb  = wq_out.strb;
  assign wr.req_ack   = 1'b0;
  assign wr.req_tag   = '0;

  // room in the write queue, held for beats already promised
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_room <= 7'(STORE_WRITES);
    end else begin
      write_room <= write_room - 7'(x_issue)
          - (block_read && rd.req_ready && walk_overwrite ?
             7'(block_beat1) - 7'(block_beat0) + 7'd1 : 7'd0)
          + 7'(wr.req_valid && wr.req_ready);
    end
  end

  // slot bookkeeping
  assign take = h_state == H_WAIT && head_rsp_valid;

  cro_seg_store_slots u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .take             (take),
      .take_plan        (packet_plan),
      .take_base        (packet_base),
      .take_beats       (packet_beats),
      .take_head        (head_rsp),
      .full             (slots_full),
      .queued           (slots_queued),
      .start            (begin_plan),
      .start_slot       (next_slot),
      .current          (current),
      .run_done         (run_done),
      .head             (head),
      .base             (current_base),
      .mine             (mine),
      .overlap          (overlap_start),
      .overlap_seq      (overlap_body.seq),
      .overlap_bytes    (overlap_body.bytes),
      .write_issue      (x_issue),
      .write_issue_slot (x_slot),
      .write_return     (return_write_valid),
      .write_return_slot(return_write.slot),
      .write_accept     (wr.req_valid && wr.req_ready),
      .write_accept_slot(wq_out.slot),
      .read_issue       (block_read && rd.req_ready),
      .read_done        (return_done),
      .read_done_slot   (return_done_slot),
      .differ           (return_differ),
      .differ_slot      (return_differ_slot),
      .event_valid      (event_valid),
      .event_ready      (event_ready),
      .event_data       (event_data),
      .issued_valid     (issued_valid),
      .issued_ready     (issued_ready),
      .issued_plan      (issued_plan),
      .release_valid    (release_valid),
      .release_beats    (release_beats)
  );

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{wq_ready, wq_count, wr.rsp_valid, wr.rsp_tag, head, root_pick.count,
                    root_pick.spare, entry.spare, leaf_header, write_end[9], follow_end, follow_body,
                    write_body.spare, write_body.fresh, word_body.spare, word_body.fresh,
                    copy_body.spare, overlap_body.spare};
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
