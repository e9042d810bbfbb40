package cro_emit_pkg;
  import cro_pkg::*;

  // context cache geometry
  localparam int CACHE_WAYS = 2;
  localparam int CACHE_SETS = 128;
  localparam int CACHE_ENTRIES = CACHE_WAYS * CACHE_SETS;
  localparam int CACHE_INDEX_W = $clog2(CACHE_ENTRIES);
  localparam int CACHE_SET_W = $clog2(CACHE_SETS);
  localparam int CACHE_WAY_W = $clog2(CACHE_WAYS);

  typedef logic [CACHE_INDEX_W-1:0] cache_index_t;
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

  // statistics counter indices
  localparam int STAT_CUT_BYTES = 0;
  localparam int STAT_DELIVERED_BYTES = 2;
  localparam int STAT_BURSTS = 4;
  localparam int STAT_CONTEXT_MISSES = 6;
  localparam int STATS = 8;

  // one payload beat as held in the lane fifo and side queues
  typedef struct packed {
    data_t     data;
    keep_t     keep;
    logic      last;
    pay_meta_t meta;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);

  // a direction as the cache and the side queues see it
  typedef struct packed {
    handle_t handle;
    logic    dir;
  } dir_key_t;

  // cache set of a direction, handle bits folded so that consecutive handles spread
  function automatic cache_set_t set_of(handle_t handle, logic dir);
    logic [4*CACHE_SET_W-1:0] wide;
    wide = (4 * CACHE_SET_W)'(handle);
    return wide[0+:CACHE_SET_W] ^ wide[CACHE_SET_W+:CACHE_SET_W]
        ^ wide[2*CACHE_SET_W+:CACHE_SET_W] ^ wide[3*CACHE_SET_W+:CACHE_SET_W] ^ CACHE_SET_W'(dir);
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

endpackage
