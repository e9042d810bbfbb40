package cro_seg_pkg;
  import cro_pkg::*;

  // plan ring: plan_t indexes it, one more bit orders its entries
  localparam int PLANS = 1 << PLAN_W;
  localparam int PLAN_SEQ_W = PLAN_W + 1;
  localparam int PLAN_ITEMS_MAX = 63;
  localparam int PLAN_ITEMS_W = $clog2(PLAN_ITEMS_MAX + 1);

  typedef logic [PLAN_SEQ_W-1:0] plan_seq_t;

  // item ring: the items of one plan are consecutive
  localparam int ITEMS = 1024;
  localparam int ITEM_INDEX_W = $clog2(ITEMS);

  typedef logic [ITEM_INDEX_W-1:0] item_index_t;

  typedef enum logic [2:0] {
    ITEM_WRITE     = 3'd0,
    ITEM_COMPARE   = 3'd1,
    ITEM_OVERWRITE = 3'd2,
    ITEM_WORD      = 3'd3,
    ITEM_COPY      = 3'd4
  } item_kind_e;

  localparam int NODE_WORD_INDEX_W = $clog2(NODE_WORDS);
  localparam int BLOCK_OFFSET_W = 8;
  localparam int BLOCK_COUNT_W = 9;
  localparam int ITEM_BODY_W = 124;

  typedef logic [NODE_WORD_INDEX_W-1:0] node_word_t;

  // new bytes into one block, and that block's leaf entry
  // The first item that touches a node popped for the plan sets fresh, and the store engine then
  // writes the rest of that node as zero. Readers fetch whole nodes, and no line may be read that
  // was last written before a reset.
  typedef struct packed {
    logic [ITEM_BODY_W-FRAME_LEN_W-BLOCK_COUNT_W-BLOCK_OFFSET_W-NODE_WORD_W-NODE_WORD_INDEX_W
           -NODE_PTR_W-2:0] spare;
    logic fresh;
    node_ptr_t leaf;
    node_word_t word;
    leaf_entry_t entry;
    logic [BLOCK_OFFSET_W-1:0] offset;
    logic [BLOCK_COUNT_W-1:0] bytes;
    frame_len_t src;
  } item_write_t;

  // bytes already buffered in the segment of root, compared and, for overwrite, replaced
  typedef struct packed {
    logic [ITEM_BODY_W-2*FRAME_LEN_W-SEQ_W-NODE_PTR_W-1:0] spare;
    node_ptr_t root;
    seq_t seq;
    frame_len_t bytes;
    frame_len_t src;
  } item_overlap_t;

  // one node word
  typedef struct packed {
    logic [ITEM_BODY_W-NODE_WORD_W-NODE_WORD_INDEX_W-NODE_PTR_W-2:0] spare;
    logic fresh;
    node_ptr_t node;
    node_word_t word;
    logic [NODE_WORD_W-1:0] value;
  } item_word_t;

  // root entries 1 to count of from, written to words at to at + count - 1 of to; span is
  // added to the span offset of every word, which moves leaf entries into another leaf. With
  // header set, word 0 of to becomes word 0 of from with its count set to at - 1 + count, so a
  // leaf keeps the next pointer that only the node itself holds.
  typedef struct packed {
    logic [ITEM_BODY_W-2*NODE_PTR_W-NODE_WORD_INDEX_W-LEAF_ENTRY_W-LEAF_SPAN_W-2:0] spare;
    logic                   header;
    logic [LEAF_SPAN_W-1:0] span;
    node_ptr_t from;
    node_ptr_t to;
    node_word_t at;
    leaf_entry_index_t count;
  } item_copy_t;

  typedef union packed {
    item_write_t   write;
    item_overlap_t overlap;
    item_word_t    word;
    item_copy_t    copy;
  } item_body_t;

  typedef struct packed {
    item_kind_e kind;
    item_body_t body;
  } plan_item_t;

  localparam int PLAN_ITEM_W = $bits(plan_item_t);

  // blocks of a reassembled datagram's chain, 1 to 36
  localparam int CHAIN_BLOCKS_W = 6;

  // seg_op_t.detail of a datagram, laid out as cro_frag's request detail
  typedef struct packed {
    logic [31-CHAIN_BLOCKS_W-NODE_PTR_W-1:0] spare;
    logic [CHAIN_BLOCKS_W-1:0]               blocks;
    logic                                    chain_valid;
    node_ptr_t                               leaf;
  } chain_detail_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_ptr_t chain_leaf(logic [31:0] detail);
    chain_detail_t chain;
    chain = chain_detail_t'(detail);
    return chain.leaf;
  endfunction

  function automatic logic [CHAIN_BLOCKS_W-1:0] chain_blocks(logic [31:0] detail);
    chain_detail_t chain;
    chain = chain_detail_t'(detail);
    return chain.blocks;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // one packet's store; a datagram's plan also names the chain its bytes are read from
  typedef struct packed {
    logic                      datagram;
    logic                      port;
    node_ptr_t                 chain;
    logic [CHAIN_BLOCKS_W-1:0] chain_blocks;
    flow_id_t                flow_id;
    logic                    dir;
    seg_ptr_t                array;
    seq_t                    seq;
    frame_len_t              length;
    policy_e                 policy;
    logic                    overlap;
    item_index_t             first;
    logic [PLAN_ITEMS_W-1:0] items;
    logic                    after_valid;
    plan_seq_t               after;
  } plan_head_t;

  localparam int PLAN_HEAD_W = $bits(plan_head_t);

  // a datagram plan handed to the store engine of its port, which reads the chain
  typedef struct packed {
    plan_t                     plan;
    logic                      port;
    node_ptr_t                 chain;
    logic [CHAIN_BLOCKS_W-1:0] chain_blocks;
    frame_len_t                length;
    logic                      after_valid;
    plan_seq_t                 after;
  } gram_job_t;

  // datagram plans waiting for a store engine, and datagram operations between admission and answer
  localparam int GRAM_JOBS = 8;
  localparam int GRAM_COUNT_W = $clog2(GRAM_JOBS + 1);

  // operations that store payload
  function automatic logic stores_payload(seg_op_e op);
    return op == SEG_DATA || op == SEG_DATAGRAM;
  endfunction

  // the after plan is done once it left the ring or was reported issued
  function automatic logic plan_done(plan_seq_t after, plan_seq_t oldest,
                                     logic [PLANS-1:0] issued);
    plan_seq_t distance;
    distance = oldest - after;
    return (distance != '0 && !distance[PLAN_SEQ_W-1]) || issued[after[PLAN_W-1:0]];
  endfunction

  // segment arrays: eight entries after a four-word header, 256 bytes in dram
  localparam int ARRAY_BITS = 2048;
  localparam int ARRAY_BEATS = ARRAY_BITS / DATA_W;
  localparam int SEG_BLOCKS_W = $clog2(SEG_BLOCKS_MAX + 1);
  localparam int SEG_LENGTH_W = $clog2(SEG_BLOCKS_MAX * BLOCK_BYTES + 1);

  // the draining head segment does not count against the holes, so an array has one entry more
  localparam int ARRAY_ENTRIES = SEG_ENTRIES + 1;
  localparam int SEG_COUNT_W = $clog2(ARRAY_ENTRIES + 1);

  typedef enum logic [1:0] {
    DRAIN_NONE    = 2'd0,
    DRAIN_WAIT    = 2'd1,
    DRAIN_QUEUED  = 2'd2,
    DRAIN_RUNNING = 2'd3
  } drain_state_e;

  // The root lists the head leaf in word 1 and the tail leaf in word root_count, the others in
  // any order, so neither word needs a field of its own.
  typedef struct packed {
    logic                    draining;
    logic [SEG_BLOCKS_W-1:0] blocks;
    seq_t                    start;
    logic [SEG_LENGTH_W-1:0] length;
    node_ptr_t               root;
    leaf_entry_index_t       root_count;
    node_ptr_t               head_leaf;
    node_ptr_t               tail_leaf;
    leaf_entry_index_t       tail_count;
    leaf_entry_index_t       head_count;
    logic [LEAF_SPAN_W-1:0]  tail_span;
    block_ptr_t              tail_block;
    logic [BLOCK_OFFSET_W-1:0] tail_first;
    logic [BLOCK_COUNT_W-1:0] tail_bytes;
  } seg_entry_t;

  localparam int SEG_ENTRY_W = $bits(seg_entry_t);

  typedef struct packed {
    flow_id_t             flow_id;
    logic                 dir;
    logic                 lane;
    seq_t                 isn;
    seq_t                 next_seq;
    logic [SEG_COUNT_W-1:0] count;
    logic [BLOCK_PTR_W:0] blocks;
    logic                 fin_valid;
    seq_t                 fin_seq;
    drain_state_e         drain;
    seq_t                 drain_published;
    logic                 published_end_of_stream;
    logic                 published_abort;
    logic                 drain_plan_valid;
    plan_seq_t            drain_plan;
    seq_t                 delivered;
    logic                 drain_gap;
    logic                 drain_end_of_stream;
    logic                 drain_abort;
    logic                 drain_counted;
    logic [31:0]          drain_cut_count;
    logic                 flushing;
    logic                 aborting;
    logic                 ended;
    logic                 dying;
    logic                 ctx_valid;
    logic                 live;
    logic                 building;
    seg_ptr_t             ready_next;
    logic                 last_plan_valid;
    plan_seq_t            last_plan;
  } seg_header_t;

  localparam int SEG_HEADER_W = $bits(seg_header_t);
  localparam int ARRAY_SPARE_W = ARRAY_BITS - SEG_HEADER_W - ARRAY_ENTRIES * SEG_ENTRY_W;

  typedef struct packed {
    logic [ARRAY_SPARE_W-1:0]         spare;
    seg_entry_t [ARRAY_ENTRIES-1:0]   entries;
    seg_header_t                      header;
  } seg_array_t;

  // serial order of two sequence numbers
  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_t seg_stop(seg_entry_t entry);
    return entry.start + seq_t'(entry.length);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int SEG_INDEX_W = $clog2(ARRAY_ENTRIES);

  // what a packet does to the segments of its direction
  typedef struct packed {
    logic [ARRAY_ENTRIES-1:0]                touched;
    logic                                    touch_any;
    logic [SEG_INDEX_W-1:0]                  first;
    logic [SEG_INDEX_W-1:0]                  last;
    logic [SEG_COUNT_W-1:0]                  insert;
    frame_len_t                              pre_len;
    frame_len_t                              post_len;
    logic [ARRAY_ENTRIES-1:0][FRAME_LEN_W-1:0] gap_len;
    logic [ARRAY_ENTRIES-1:0]                  overlap_valid;
    logic [ARRAY_ENTRIES-1:0][FRAME_LEN_W-1:0] overlap_src;
    logic [ARRAY_ENTRIES-1:0][FRAME_LEN_W-1:0] overlap_len;
    logic [RESERVE_BLOCKS_W-1:0]             blocks;
    logic [RESERVE_NODES_W-1:0]              nodes;
    logic                                    root_full;
    // the first touched segment ends at the in-order point, so its root restarts
    logic                                    at_point;
    // that segment would pass the range of its entry's blocks or length
    logic                                    entry_full;
    logic                                    too_long;
    logic                                    ninth;
    logic                                    pre_pack;
    logic [ARRAY_ENTRIES-1:0]                merge_pack;
  } decide_t;

  // what a plan publishes to its direction's drain once issued
  typedef struct packed {
    logic valid;
    seq_t stop;
    logic end_of_stream;
    logic abort_stream;
  } publish_t;

  // requests through the array pipe
  typedef enum logic [3:0] {
    REQ_OP     = 4'd0,
    REQ_COMMIT = 4'd1,
    REQ_REPORT = 4'd2,
    REQ_POP    = 4'd3,
    REQ_COUNT  = 4'd4,
    REQ_EVICT  = 4'd5,
    REQ_FILL   = 4'd6,
    REQ_LINK   = 4'd7,
    REQ_UNLINK = 4'd8
  } req_kind_e;

  typedef struct packed {
    req_kind_e   kind;
    seg_ptr_t    array;
    seg_op_t     op;
    logic        peer;
    logic        lane;
    plan_seq_t   plan;
    publish_t    publish;
    logic [31:0] cut_count;
    seg_ptr_t    carry_seg_ptr;
    logic        carry_seg_valid;
    seq_t        carry_next_seq;
    logic        carry_hold;
    frame_len_t  trim;
    // the segment that ends at the in-order point takes no more bytes
    logic        close;
  } seg_req_t;

  // outcome of a store handed back by the plan builder
  typedef enum logic [1:0] {
    STORE_DONE    = 2'd0,
    STORE_REFUSED = 2'd1,
    STORE_FLUSHED = 2'd2
  } store_outcome_e;

  typedef struct packed {
    seg_op_t                      op;
    seg_ptr_t                     array;
    logic                         new_array;
    store_outcome_e               outcome;
    logic                         root_full;
    logic                         close_point;
    seg_entry_t [ARRAY_ENTRIES-1:0] entries;
    logic [SEG_COUNT_W-1:0]       count;
    logic [RESERVE_BLOCKS_W-1:0]  blocks;
    // blocks of a running drain's earlier leaves, no longer counted
    logic [SEG_BLOCKS_W-1:0]      dropped;
    logic                         plan_valid;
    plan_t                        plan;
    plan_seq_t                    plan_seq;
    frame_len_t                   trim;
  } seg_commit_t;

  // an operation handed from the array pipe to the plan builder
  typedef struct packed {
    seg_op_t                      op;
    seg_ptr_t                     array;
    logic                         new_array;
    decide_t                      decision;
    seg_header_t                  header;
    seg_entry_t [ARRAY_ENTRIES-1:0] entries;
    // payload bytes in front of op.seq on the store stream
    frame_len_t                   trim;
  } seg_build_t;

endpackage
