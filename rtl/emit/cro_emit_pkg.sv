package cro_emit_pkg;
  import cro_pkg::*;

  // context cache geometry
  localparam int CACHE_WAYS = 8;
  localparam int CACHE_SETS = 32;
  localparam int CACHE_ENTRIES = CACHE_WAYS * CACHE_SETS;
  localparam int CACHE_INDEX_W = $clog2(CACHE_ENTRIES);
  localparam int CACHE_SET_W = $clog2(CACHE_SETS);
  localparam int CACHE_WAY_W = $clog2(CACHE_WAYS);

  typedef logic [CACHE_INDEX_W-1:0] cache_index_t;

  // the data ram is split in two banks by the low way bit, each with its own slot write queue
  localparam int WRITE_QUEUES = 2;
  typedef logic [CACHE_SET_W-1:0] cache_set_t;

  // replay history length in bytes, 0 to 64
  localparam int COUNT_W = BEAT_BYTES_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // lane queues
  localparam int LANE_FIFO_BEATS = 128;
  localparam int NOTICE_DEPTH = SLOTS;
  localparam int SIDE_QUEUES = 4;
  localparam int SIDE_DEPTH = 16;
  localparam int SIDE_W = $clog2(SIDE_QUEUES);
  localparam int OUTSTANDING = 32;

  // notices of a lane, numbered in order
  localparam int NOTICE_SEQ_W = $clog2(NOTICE_DEPTH) + 1;

  typedef logic [NOTICE_SEQ_W-1:0] notice_seq_t;

  // drain slots and the read ring behind them
  localparam int DRAIN_SLOTS = 16;
  localparam int DRAIN_SLOT_W = $clog2(DRAIN_SLOTS);
  localparam int DRAIN_RING_BEATS = 128;
  localparam int DRAIN_RING_W = $clog2(DRAIN_RING_BEATS);
  localparam int DRAIN_PIECES = 128;

  // stop pieces of one slot in flight: the piece queue, the ring's stage and its two outputs
  localparam int PENDING_MAX = DRAIN_PIECES + 3;
  localparam int PENDING_W = $clog2(PENDING_MAX + 1);

  typedef logic [PENDING_W-1:0] pending_t;

  // leaves read ahead for the drain slots
  localparam int LEAF_BUFFERS = 8;
  localparam int LEAF_INDEX_W = $clog2(LEAF_BUFFERS);
  localparam int LEAF_BEAT_W = LEAF_INDEX_W + 2;

  typedef logic [LEAF_INDEX_W-1:0] leaf_index_t;
  typedef logic [LEAF_BEAT_W-1:0] leaf_beat_t;

  typedef enum logic [1:0] {
    LEAF_EMPTY   = 2'd0,
    LEAF_ISSUE   = 2'd1,
    LEAF_READING = 2'd2,
    LEAF_READY   = 2'd3
  } leaf_state_e;

  // read tags below the ring size name a ring beat, the top eighth of the tag space a leaf buffer
  localparam int LEAF_TAG_W = 3;
  localparam logic [LEAF_TAG_W-1:0] LEAF_TAG = '1;

  typedef logic [DRAIN_SLOT_W-1:0] drain_slot_t;
  typedef logic [DRAIN_RING_W-1:0] drain_ring_t;

  function automatic drain_ring_t ring_add(drain_ring_t base, logic [2:0] step);
    logic [DRAIN_RING_W:0] sum;
    sum = {1'b0, base} + {{(DRAIN_RING_W - 2) {1'b0}}, step};
    return (sum >= (DRAIN_RING_W + 1)'(unsigned'(DRAIN_RING_BEATS))) ?
        drain_ring_t'(sum - (DRAIN_RING_W + 1)'(unsigned'(DRAIN_RING_BEATS))) : drain_ring_t'(sum);
  endfunction
  typedef logic [8:0] block_bytes_t;

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_READY  = 2'd1,
    SLOT_FETCH  = 2'd2,
    SLOT_ISSUED = 2'd3
  } slot_state_e;

  // where a drain slot stands in its leaf chain
  typedef struct packed {
    node_ptr_t         leaf;
    leaf_entry_index_t word;
    block_bytes_t      skip;
    seq_t              cur;
    seq_t              delta;
    logic              gap;
    logic              tail_kept;
    block_ptr_t        tail_block;
  } drain_pos_t;

  typedef enum logic [1:0] {
    PIECE_DATA = 2'd0,
    PIECE_END  = 2'd1,
    PIECE_FREE = 2'd2
  } piece_e;

  // one block read, stream end or deferred free, queued in issue order
  typedef struct packed {
    piece_e      kind;
    drain_slot_t slot;
    logic [1:0]  beats;
    logic [5:0]  first;
    logic [6:0]  last;
    seq_t        offset;
    logic        gap;
    logic        reaches_stop;
    logic        end_of_stream;
    logic        aborted;
    logic        free;
    block_ptr_t  block;
  } piece_t;

  // statistics counter indices
  localparam int STAT_CUT_BYTES = 0;
  localparam int STAT_DELIVERED_BYTES = 2;
  localparam int STAT_BURSTS = 4;
  localparam int STAT_CONTEXT_MISSES = 6;
  localparam int STAT_GAP_BYTES = 8;
  localparam int STATS = 10;

  // one payload beat as held in the lane fifo and side queues
  typedef struct packed {
    data_t     data;
    keep_t     keep;
    logic      last;
    pay_meta_t meta;
  } beat_t;

  // a direction as the cache and the side queues see it
  typedef struct packed {
    handle_t handle;
    logic    dir;
  } dir_key_t;

  // cache set of a direction, handle bits folded so that consecutive handles spread
  localparam int SET_FOLDS = (HANDLE_W + CACHE_SET_W - 1) / CACHE_SET_W;

  function automatic cache_set_t set_of(handle_t handle, logic dir);
    logic [SET_FOLDS*CACHE_SET_W-1:0] wide;
    cache_set_t set;
    wide = (SET_FOLDS * CACHE_SET_W)'(handle);
    set  = CACHE_SET_W'(dir);
    for (int f = 0; f < SET_FOLDS; f++) begin
      set = set ^ wide[f*CACHE_SET_W+:CACHE_SET_W];
    end
    return set;
  endfunction

  // last 64 bytes of the history followed by the first bytes of a beat
  /* verilator lint_off UNUSEDSIGNAL */
  // the upper half of the join only feeds bytes shifted down into the lower one
  function automatic data_t history_shift(data_t history, data_t beat, count_t bytes);
    logic [2*DATA_W-1:0] joined;
    joined = {beat, history} >> {bytes, 3'b000};
    return joined[DATA_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the newest bytes of a history, packed from byte 0
  function automatic data_t history_tail(data_t history, count_t bytes);
    count_t skip;
    skip = count_t'(BEAT_BYTES) - bytes;
    return history >> {skip, 3'b000};
  endfunction

  // history length after a beat, saturating at one beat
  function automatic count_t history_grow(count_t count, count_t bytes);
    logic [COUNT_W:0] total;
    total = {1'b0, count} + {1'b0, bytes};
    return (total > (COUNT_W + 1)'(unsigned'(BEAT_BYTES))) ? count_t'(BEAT_BYTES) : count_t'(total);
  endfunction

  function automatic keep_t keep_of(count_t bytes);
    return (bytes >= count_t'(KEEP_W)) ? '1 : ((KEEP_W)'(1) << bytes) - KEEP_W'(1);
  endfunction

  // a payload beat as queued: payload is packed from byte 0, so keep follows from the length
  typedef struct packed {
    data_t     data;
    logic      last;
    pay_meta_t meta;
  } stored_t;

  localparam int STORED_W = $bits(stored_t);

  function automatic keep_t packed_keep(logic last, frame_len_t length);
    count_t tail;
    tail = (length == '0) ? '0 : count_t'(BEAT_BYTES_W'(length - frame_len_t'(1))) + count_t'(1);
    return last ? keep_of(tail) : '1;
  endfunction

  function automatic beat_t beat_of(stored_t stored);
    beat_t beat;
    beat.data = stored.data;
    beat.keep = packed_keep(stored.last, stored.meta.length);
    beat.last = stored.last;
    beat.meta = stored.meta;
    return beat;
  endfunction

endpackage
