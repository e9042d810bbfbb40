package cro_frag_pkg;
  import cro_pkg::*;

  // datagram table
  localparam int DESCRIPTORS = 4096;
  localparam int DESC_INDEX_W = $clog2(DESCRIPTORS);
  localparam int TAG_ROWS = 512;
  localparam int TAG_ROW_W = $clog2(TAG_ROWS);
  localparam int TAG_WAYS = 5;
  localparam int TAG_WAY_W = $clog2(TAG_WAYS);
  localparam int TAG_SIG_W = 15;
  localparam int TAG_STAMP_W = 14;
  localparam int TAG_STAMP_SHIFT = TIME_W - TAG_STAMP_W;
  localparam int FRAG_STASH = 16;
  localparam int FRAG_STASH_W = $clog2(FRAG_STASH);
  localparam int VICTIMS = 2 * TAG_WAYS;
  localparam int DESC_CACHE = 4;
  localparam int DESC_CACHE_W = $clog2(DESC_CACHE);

  typedef logic [DESC_INDEX_W-1:0] desc_index_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [TAG_SIG_W-1:0] tag_sig_t;
  typedef logic [TAG_STAMP_W-1:0] tag_stamp_t;

  function automatic tag_stamp_t stamp_of(time_t tick);
    return tag_stamp_t'(tick >> TAG_STAMP_SHIFT);
  endfunction

  // one way of a tag row, alt being the row the entry would take in the other table.
  // a lookup matches alt as well as sig, so alt adds about 9.3 bits to the signature
  typedef struct packed {
    logic        valid;
    tag_sig_t    sig;
    tag_row_t    alt;
    desc_index_t desc;
    tag_stamp_t  stamp;
  } tag_t;

  typedef tag_t [TAG_WAYS-1:0] tag_row_entries_t;

  localparam int TAG_ENTRIES_W = $bits(tag_row_entries_t);

  typedef struct packed {
    logic        valid;
    tag_row_t    row_a;
    tag_row_t    row_b;
    tag_sig_t    sig;
    desc_index_t desc;
    tag_stamp_t  stamp;
  } stash_t;

  // where a datagram's tag sits
  typedef struct packed {
    logic                    in_stash;
    logic                    table_b;
    tag_row_t                row;
    logic [TAG_WAY_W-1:0]    way;
    logic [FRAG_STASH_W-1:0] stash;
  } tag_loc_t;

  typedef struct packed {
    tag_row_t row_a;
    tag_row_t row_b;
    tag_sig_t sig;
  } tag_hash_t;

  typedef enum logic [1:0] {
    TAG_LOOKUP = 2'd0,
    TAG_INSERT = 2'd1,
    TAG_REMOVE = 2'd2,
    TAG_SWEEP  = 2'd3
  } tag_op_e;

  // exact datagram identity, hashed from its most significant bit
  typedef struct packed {
    logic         is_ipv6;
    logic [127:0] src;
    logic [127:0] dst;
    logic [31:0]  ident;
  } frag_key_t;

  localparam int FRAG_KEY_W = $bits(frag_key_t);
  localparam int FRAG_HASH_W = 64;

  // datagram limits in 8-byte units and 256-byte blocks
  localparam int DATAGRAM_BYTES = 9216;
  localparam int UNITS = DATAGRAM_BYTES / 8;
  localparam int UNIT_W = $clog2(UNITS + 1);
  localparam int FRAG_BLOCKS = DATAGRAM_BYTES / BLOCK_BYTES;
  localparam int FRAG_BLOCK_W = $clog2(FRAG_BLOCKS);
  localparam int DESC_BEATS = 8;
  localparam int DESC_BYTES = DESC_BEATS * BEAT_BYTES;
  localparam int TCP_MIN_BYTES = 20;

  typedef struct packed {
    logic [7:0] spare;
    logic       valid;
    block_ptr_t ptr;
  } frag_block_t;

  // beats 0 and 1 of a descriptor
  typedef struct packed {
    logic [356:0]      spare;
    time_t             opened;
    logic [15:0]       l4_sum;
    logic [UNIT_W-1:0] unit_count;
    frame_len_t        max_end;
    frame_len_t        total;
    logic              end_known;
    logic              first_seen;
    logic [7:0]        hdr_len;
    ts_t               ts_value;
    logic              ts_present;
    logic [3:0]        wscale;
    logic              wscale_present;
    logic [15:0]       window;
    tcp_flags_t        flags;
    seq_t              ack;
    seq_t              seq;
    policy_e           policy;
    logic              dir;
    flow_key_t         flow_key;
    frag_key_t         key;
  } frag_head_t;

  // 512-byte descriptor at FRAG_BASE + 512i, beat b in bits 512b+511 to 512b
  typedef struct packed {
    logic [383:0]                  block_spare;
    frag_block_t [FRAG_BLOCKS-1:0] blocks;
    logic [383:0]                  coverage_spare;
    logic [UNITS-1:0]              coverage;
    frag_head_t                    head;
  } frag_desc_t;

  // statistics increments
  localparam int FRAG_STAT_RECEIVED = 0;
  localparam int FRAG_STAT_DATAGRAMS = 1;
  localparam int FRAG_STAT_OVERLAP = 2;
  localparam int FRAG_STAT_TINY = 3;
  localparam int FRAG_STAT_OVERSIZE = 4;
  localparam int FRAG_STAT_TIMEOUT = 5;
  localparam int FRAG_STAT_TABLE_FULL = 6;
  localparam int FRAG_STAT_POOL_EMPTY = 7;
  localparam int FRAG_STAT_SECOND_LAST = 8;
  localparam int FRAG_STAT_MALFORMED = 9;
  localparam int FRAG_STAT_CHECKSUM = 10;
  localparam int FRAG_STATS = 11;

  // datagram key from the ip header at the head of the payload stream
  function automatic frag_key_t key_of(logic is_ipv6, logic [31:0] ident, data_t head);
    frag_key_t result;
    result = '0;
    result.is_ipv6 = is_ipv6;
    result.ident = ident;
    for (int i = 0; i < 16; i++) begin
      if (is_ipv6) begin
        result.src[127-8*i-:8] = head[8*(8+i)+:8];
        result.dst[127-8*i-:8] = head[8*(24+i)+:8];
      end else if (i < 4) begin
        result.src[31-8*i-:8] = head[8*(12+i)+:8];
        result.dst[31-8*i-:8] = head[8*(16+i)+:8];
      end
    end
    return result;
  endfunction

  typedef enum logic [4:0] {
    S_IDLE,
    S_HASH,
    S_LOOKUP,
    S_FETCH,
    S_READ,
    S_READ_WAIT,
    S_VERIFY,
    S_MASK,
    S_JUDGE,
    S_INSERT,
    S_RESERVE,
    S_GRANT,
    S_POP,
    S_WRITE,
    S_UPDATE,
    S_STORE,
    S_EVICT,
    S_SUM,
    S_NODE_RESERVE,
    S_NODE_GRANT,
    S_NODE_POP,
    S_LEAF_WRITE,
    S_OFFER,
    S_RELEASE,
    S_REMOVE,
    S_SKIP,
    S_SWEEP,
    S_CHAIN_READ,
    S_CHAIN_WAIT,
    S_CHAIN_FREE,
    S_CHAIN_NODE
  } frag_state_e;

  // ones-complement sum of two 16-bit words
  function automatic logic [15:0] add16(logic [15:0] a, logic [15:0] b);
    logic [16:0] partial;
    partial = {1'b0, a} + {1'b0, b};
    return partial[15:0] + {15'b0, partial[16]};
  endfunction

  // request detail of a reassembled datagram
  typedef struct packed {
    logic [3:0] spare;
    logic [5:0] blocks;
    logic       chain_valid;
    node_ptr_t  leaf;
  } frag_detail_t;

endpackage
