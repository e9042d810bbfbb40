package cro_pkg;

  // ports, lanes and stream widths
  localparam int PORTS = 2;
  localparam int LANES = 2;
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_BYTES_W = $clog2(BEAT_BYTES);

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [KEEP_W-1:0] keep_t;

  // frame and ring limits
  localparam int MAX_FRAME_BYTES = 9600;
  localparam int FRAME_LEN_W = 14;
  localparam int RING_BEATS = 512;
  localparam int RING_PTR_W = $clog2(RING_BEATS);
  localparam int SLOTS = 256;
  localparam int SLOT_W = $clog2(SLOTS);

  typedef logic [FRAME_LEN_W-1:0] frame_len_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  // sequence space and time
  localparam int SEQ_W = 32;
  localparam int TIME_W = 24;
  localparam int TS_W = 32;
  localparam int WINDOW_W = 16;
  localparam int WSCALE_W = 4;
  localparam int WSCALE_MAX = 14;
  localparam logic [WSCALE_W-1:0] WSCALE_UNKNOWN = 4'd15;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [TS_W-1:0] ts_t;

  // flow identity
  localparam int HANDLE_W = 22;
  localparam int GEN_W = 10;
  localparam int FLOW_ID_W = GEN_W + HANDLE_W;
  localparam int HANDLES = 1 << HANDLE_W;

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [GEN_W-1:0] gen_t;

  typedef struct packed {
    gen_t    gen;
    handle_t handle;
  } flow_id_t;

  // canonical flow key: endpoint a is the lower (address, port) pair
  localparam int ADDR_PAIR_W = 128;
  localparam int PORT_W = 16;

  typedef struct packed {
    logic                   is_ipv6;
    logic [ADDR_PAIR_W-1:0] addr_pair;
    logic [PORT_W-1:0]      port_a;
    logic [PORT_W-1:0]      port_b;
  } flow_key_t;

  localparam int FLOW_KEY_W = $bits(flow_key_t);

  // keyed toeplitz hashes
  localparam int HASH_W = 32;
  localparam int HASH_KEY_W = 192;
  localparam int DIGEST_IN_W = 256;
  localparam int DIGEST_KEY_W = 384;

  typedef logic [HASH_W-1:0] hash_t;
  typedef logic [HASH_KEY_W-1:0] hash_key_t;
  typedef logic [DIGEST_KEY_W-1:0] digest_key_t;

  // flow table and cache geometry
  localparam int BUCKET_WAYS = 4;
  localparam int BUCKET_LOG2_MIN = 10;
  localparam int BUCKET_LOG2_MAX = 20;
  localparam int BUCKET_W = BUCKET_LOG2_MAX;
  localparam int WAY_W = 2;
  localparam int STASH_ENTRIES = 64;
  localparam int STASH_W = $clog2(STASH_ENTRIES);
  localparam int FCACHE_RECORDS = 8192;
  localparam int FCACHE_WAYS = 4;
  localparam int FCACHE_SETS = FCACHE_RECORDS / FCACHE_WAYS;
  localparam int FCACHE_SET_W = $clog2(FCACHE_SETS);
  localparam int MISS_ENTRIES = 64;
  localparam int MISS_W = $clog2(MISS_ENTRIES);
  localparam int MAX_DISPLACEMENTS = 8;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [FCACHE_SET_W-1:0] fcache_set_t;

  // home of a record: a bucket way, or a stash slot
  typedef struct packed {
    logic                in_stash;
    logic [BUCKET_W-1:0] bucket;
    logic [WAY_W-1:0]    way;
    logic [STASH_W-1:0]  stash_slot;
  } home_t;

  // tcp flags in header bit order
  typedef struct packed {
    logic cwr;
    logic ece;
    logic urg;
    logic ack;
    logic psh;
    logic rst;
    logic syn;
    logic fin;
  } tcp_flags_t;

  // per-direction tcp state
  typedef enum logic [2:0] {
    TCP_NONE   = 3'd0,
    TCP_SYN    = 3'd1,
    TCP_OPEN   = 3'd2,
    TCP_FIN    = 3'd3,
    TCP_CLOSED = 3'd4,
    TCP_RESET  = 3'd5,
    TCP_PICKED = 3'd6
  } tcp_state_e;

  // segment arrays
  localparam int SEG_PTR_W = 18;
  localparam int SEG_ENTRIES = 8;

  typedef logic [SEG_PTR_W-1:0] seg_ptr_t;

  // per-direction half of the flow record
  typedef struct packed {
    seq_t                next_seq;
    seq_t                isn;
    logic [WINDOW_W-1:0] window;
    logic [WSCALE_W-1:0] wscale;
    logic                syn_window;
    ts_t                 ts_recent;
    logic                ts_enabled;
    tcp_state_e          state;
    logic                lane;
    logic                lane_valid;
    seg_ptr_t            seg_ptr;
    logic                seg_valid;
    logic                ctx_valid;
    logic                ctx_replay;
    logic                fin_seen;
  } dir_state_t;

  localparam int DIR_STATE_W = $bits(dir_state_t);

  // flow record, one 64-byte DRAM word
  localparam int RECORD_W = 512;
  localparam int RECORD_BYTES = RECORD_W / 8;

  typedef struct packed {
    logic       valid;
    logic       reset_seen;
    logic       picked_up;
    logic       initiator;
    flow_key_t  key;
    flow_id_t   flow_id;
    time_t      last_seen;
    dir_state_t dir1;
    dir_state_t dir0;
  } flow_fields_t;

  localparam int RECORD_USED_W = $bits(flow_fields_t);
  localparam int RECORD_SPARE_W = RECORD_W - RECORD_USED_W;

  typedef struct packed {
    logic [RECORD_SPARE_W-1:0] spare;
    flow_fields_t              fields;
  } flow_record_t;

  // reason codes on pass-through
  localparam int REASON_W = 6;

  typedef enum logic [REASON_W-1:0] {
    REASON_NONE          = 6'd0,
    REASON_NON_TCP       = 6'd1,
    REASON_MAC_ERROR     = 6'd2,
    REASON_IP_CHECKSUM   = 6'd3,
    REASON_TCP_CHECKSUM  = 6'd4,
    REASON_MALFORMED     = 6'd5,
    REASON_UNSUPPORTED   = 6'd6,
    REASON_FRAGMENT      = 6'd7,
    REASON_NO_FLOW       = 6'd8,
    REASON_TABLE_FULL    = 6'd9,
    REASON_OUT_OF_WINDOW = 6'd10,
    REASON_PAWS          = 6'd11,
    REASON_OVERSIZE      = 6'd12,
    REASON_FLOW_RESET    = 6'd13,
    REASON_OLD_DATA      = 6'd14,
    REASON_NO_BUFFER     = 6'd15,
    REASON_OTHER_LANE    = 6'd16,
    REASON_RST_INEXACT   = 6'd17,
    REASON_SEGMENTS_LEFT = 6'd18
  } reason_e;

  localparam int REASONS = 19;

  // event queue entries
  localparam int EVENT_TYPE_W = 5;
  localparam int EVENT_DETAIL_W = 26;

  typedef enum logic [EVENT_TYPE_W-1:0] {
    EVENT_OUT_OF_WINDOW    = 5'd0,
    EVENT_RST_INEXACT      = 5'd1,
    EVENT_RST_VALID        = 5'd2,
    EVENT_TABLE_FULL       = 5'd3,
    EVENT_RETRANS_DIFFER   = 5'd4,
    EVENT_NINTH_HOLE       = 5'd5,
    EVENT_PAWS             = 5'd6,
    EVENT_FRAG_OVERLAP     = 5'd7,
    EVENT_FRAG_TINY        = 5'd8,
    EVENT_FRAG_OVERSIZE    = 5'd9,
    EVENT_FRAG_TIMEOUT     = 5'd10,
    EVENT_QUOTA_FLUSH      = 5'd11,
    EVENT_PRESSURE_FLUSH   = 5'd12,
    EVENT_POOL_EMPTY       = 5'd13,
    EVENT_HANDLES_EMPTY    = 5'd14,
    EVENT_FRAG_TABLE_FULL  = 5'd15,
    EVENT_SEG_ARRAYS_EMPTY = 5'd16,
    EVENT_OVERSIZE         = 5'd17
  } event_e;

  typedef struct packed {
    event_e                    kind;
    flow_id_t                  flow_id;
    logic                      dir;
    seq_t                      seq;
    logic [EVENT_DETAIL_W-1:0] detail;
  } event_t;

  localparam int EVENT_W = $bits(event_t);

  // overlap policy
  typedef enum logic {
    POLICY_FIRST_WINS = 1'b0,
    POLICY_LAST_WINS  = 1'b1
  } policy_e;

  localparam int POLICY_ENTRIES = 16;

  typedef struct packed {
    logic         valid;
    logic         is_ipv6;
    logic [127:0] prefix;
    logic [7:0]   prefix_len;
    policy_e      policy;
  } policy_entry_t;

  // ip fragment fields carried by a descriptor
  typedef struct packed {
    logic        is_fragment;
    logic [31:0] ident;
    logic [12:0] offset_units;
    logic        more;
    logic [15:0] l4_sum;
  } frag_info_t;

  // descriptor of one parsed tcp packet, held in the slot table
  typedef struct packed {
    logic        port;
    slot_t       slot;
    flow_key_t   key;
    logic        dir;
    seq_t        seq;
    seq_t        ack;
    tcp_flags_t  flags;
    logic [15:0] window;
    logic        wscale_present;
    logic [3:0]  wscale;
    logic        ts_present;
    ts_t         ts_value;
    frame_len_t  payload_len;
    logic [9:0]  payload_start;
    policy_e     policy;
    frag_info_t  frag;
  } desc_t;

  localparam int DESC_W = $bits(desc_t);

  // payload handling decided by the lookup pipeline
  typedef enum logic [1:0] {
    ACTION_NONE  = 2'd0,
    ACTION_CUT   = 2'd1,
    ACTION_STORE = 2'd2
  } action_e;

  localparam int PLAN_W = 8;

  typedef logic [PLAN_W-1:0] plan_t;

  // verdict returned to the ring, one per slot
  typedef struct packed {
    slot_t      slot;
    logic       flow_valid;
    flow_id_t   flow_id;
    logic       dir;
    reason_e    reason;
    action_e    action;
    logic       lane;
    seq_t       offset;
    frame_len_t trim;
    frame_len_t length;
    logic       end_of_stream;
    logic       abort;
    plan_t      plan;
    logic       gap;
  } verdict_t;

  localparam int VERDICT_W = $bits(verdict_t);

  // lookup pipeline request sources, in arbiter priority order
  typedef enum logic [2:0] {
    SOURCE_PORT0     = 3'd0,
    SOURCE_PORT1     = 3'd1,
    SOURCE_FRAG      = 3'd2,
    SOURCE_DRAIN     = 3'd3,
    SOURCE_AGE_PROBE = 3'd4,
    SOURCE_AGE_FLUSH = 3'd5,
    SOURCE_SEG_FLUSH = 3'd6
  } source_e;

  // control request from a bounded request slot
  typedef struct packed {
    source_e     source;
    flow_key_t   key;
    flow_id_t    flow_id;
    logic        dir;
    seq_t        seq;
    logic [31:0] detail;
  } ctl_req_t;

  localparam int CTL_REQ_W = $bits(ctl_req_t);

  // dram
  localparam int MEM_ADDR_W = 40;
  localparam int MEM_ID_W = 8;
  localparam int MEM_TAG_W = 8;
  localparam int MEM_BEATS_W = 2;
  localparam int BLOCK_BYTES = 256;
  localparam int BLOCK_BEATS = BLOCK_BYTES / BEAT_BYTES;
  localparam int BLOCK_PTR_W = 23;
  localparam int READS_IN_FLIGHT = 128;

  typedef logic [MEM_ADDR_W-1:0] mem_addr_t;
  typedef logic [MEM_TAG_W-1:0] mem_tag_t;
  typedef logic [MEM_BEATS_W-1:0] mem_beats_t;
  typedef logic [BLOCK_PTR_W-1:0] block_ptr_t;


  // lookup pipeline request after the hash stage
  typedef struct packed {
    source_e     source;
    logic        port;
    slot_t       slot;
    flow_key_t   key;
    bucket_t     bucket1;
    bucket_t     bucket2;
    fcache_set_t set;
    desc_t       desc;
    ctl_req_t    ctl;
  } pipe_req_t;

  // fcache lookup outcome handed to tcpst
  typedef enum logic [1:0] {
    LOOKUP_FOUND   = 2'd0,
    LOOKUP_CREATED = 2'd1,
    LOOKUP_ABSENT  = 2'd2,
    LOOKUP_REFUSED = 2'd3
  } lookup_e;

  // classification of a data packet against the receiver window
  typedef enum logic [2:0] {
    CLASS_CONTROL    = 3'd0,
    CLASS_IN_ORDER   = 3'd1,
    CLASS_FUTURE     = 3'd2,
    CLASS_PARTLY_OLD = 3'd3,
    CLASS_OLD        = 3'd4,
    CLASS_OUTSIDE    = 3'd5,
    CLASS_DROPPED    = 3'd6
  } class_e;

  // segment store operations requested by dispatch
  typedef enum logic [2:0] {
    SEG_NONE      = 3'd0,
    SEG_DATA      = 3'd1,
    SEG_FLUSH     = 3'd2,
    SEG_FLUSH_ALL = 3'd3,
    SEG_DELETE    = 3'd4,
    SEG_DRAIN_END = 3'd5,
    SEG_DATAGRAM  = 3'd6
  } seg_op_e;

  // what a deletion or valid rst needs of one record direction as it was before the request
  typedef struct packed {
    seg_ptr_t seg_ptr;
    logic     seg_valid;
    seq_t     next_seq;
    seq_t     isn;
    logic     lane;
    logic     open;
    logic     ctx_valid;
    logic     ctx_replay;
  } seg_dir_t;

  typedef struct packed {
    pipe_req_t    req;
    flow_record_t record;
    lookup_e      lookup;
    time_t        now;
  } tcpst_in_t;

  // record fields that only an accepted packet changes, as the request found them
  typedef struct packed {
    time_t last_seen;
    ts_t   ts_recent;
    logic  lane;
    logic  lane_valid;
    logic  fin_seen;
  } tcpst_prior_t;

  typedef struct packed {
    pipe_req_t    req;
    flow_record_t record;
    logic         write_back;
    logic         delete_flow;
    logic         recreate;
    class_e       pkt_class;
    reason_e      reason;
    action_e      action;
    logic         dir;
    logic         lane;
    seq_t         seq;
    seq_t         offset;
    frame_len_t   trim;
    frame_len_t   length;
    logic         end_of_stream;
    logic         abort;
    seg_op_e      seg_op;
    logic         event_valid;
    event_t       event_data;
    seg_dir_t     seg_dir0;
    seg_dir_t     seg_dir1;
    tcpst_prior_t prior;
  } tcpst_out_t;

  // segment store request and result
  localparam int SEG_TAG_W = 4;

  typedef logic [SEG_TAG_W-1:0] seg_tag_t;

  typedef struct packed {
    seg_op_e     op;
    seg_tag_t    tag;
    flow_id_t    flow_id;
    logic        dir;
    logic        port;
    slot_t       slot;
    logic        lane;
    seg_ptr_t    seg_ptr;
    logic        seg_valid;
    seq_t        next_seq;
    seq_t        isn;
    seg_ptr_t    peer_seg_ptr;
    logic        peer_seg_valid;
    seq_t        peer_next_seq;
    seq_t        peer_isn;
    logic        peer_lane;
    logic        peer_ctx_valid;
    logic [31:0] peer_cut_count;
    logic        open;
    logic        peer_open;
    seq_t        seq;
    frame_len_t  length;
    logic        fin;
    policy_e     policy;
    logic        ctx_valid;
    logic [31:0] cut_count;
    logic [31:0] detail;
    logic        gap;
  } seg_op_t;

  typedef struct packed {
    seg_tag_t tag;
    seg_ptr_t seg_ptr;
    logic     seg_valid;
    seq_t     next_seq;
    action_e  action;
    reason_e  reason;
    plan_t    plan;
    logic     gap;
    logic     end_of_stream;
    logic     count_needed;
    logic     hold_handle;
    logic     fin_reached;
    logic     stream_begun;
    logic     event_valid;
    event_t   event_data;
  } seg_res_t;

  // index nodes: 256-byte leaf and root nodes in the link-table region
  localparam int NODE_PTR_W = 21;
  localparam int NODE_WORDS = 32;
  localparam int LEAF_ENTRIES = NODE_WORDS - 1;
  localparam int ROOT_ENTRIES = NODE_WORDS - 1;
  localparam int LEAF_ENTRY_W = $clog2(NODE_WORDS);
  localparam int SEG_BLOCKS_MAX = LEAF_ENTRIES * ROOT_ENTRIES;
  localparam int LEAF_SPAN_W = 13;
  localparam int NODE_WORD_W = 64;

  typedef logic [NODE_PTR_W-1:0] node_ptr_t;
  typedef logic [LEAF_ENTRY_W-1:0] leaf_entry_index_t;

  // word 0 of a leaf node
  typedef struct packed {
    logic [NODE_WORD_W-NODE_PTR_W-LEAF_ENTRY_W-2:0] spare;
    logic                                           next_valid;
    node_ptr_t                                      next;
    leaf_entry_index_t                              count;
  } leaf_header_t;

  // words 1 to 31 of a leaf node, one block each in stream order
  typedef struct packed {
    logic [NODE_WORD_W-BLOCK_PTR_W-8-9-LEAF_SPAN_W-1:0] spare;
    logic [LEAF_SPAN_W-1:0]                             span_offset;
    logic [8:0]                                         bytes;
    logic [7:0]                                         first;
    block_ptr_t                                         block;
  } leaf_entry_t;

  // words 1 to 31 of a root node, one leaf each in sequence order
  typedef struct packed {
    logic [NODE_WORD_W-NODE_PTR_W-SEQ_W-LEAF_ENTRY_W-1:0] spare;
    leaf_entry_index_t                                    count;
    seq_t                                                 start;
    node_ptr_t                                            leaf;
  } root_entry_t;

  // drain handed from a ready list to an emit slot
  typedef struct packed {
    flow_id_t          flow_id;
    logic              dir;
    seg_ptr_t          seg_ptr;
    node_ptr_t         leaf;
    leaf_entry_index_t entry;
    logic [7:0]        skip;
    seq_t              start;
    seq_t              stop;
    seq_t              offset;
    logic [31:0]       cut_count;
    logic              gap;
    seq_t              gap_bytes;
    logic              end_of_stream;
    logic              abort;
    logic              dying;
    logic              ctx_valid;
  } drain_t;

  // detail of a drain-done report: the stop's flags, and a drain without a leaf
  typedef struct packed {
    logic [31-SEG_PTR_W-3:0] spare;
    logic                    leafless;
    logic                    abort;
    logic                    end_of_stream;
    seg_ptr_t                seg_ptr;
  } drain_done_t;

  // buffer resources returned to cro_buf
  typedef enum logic [1:0] {
    FREE_BLOCK = 2'd0,
    FREE_NODE  = 2'd1,
    FREE_ARRAY = 2'd2
  } free_kind_e;

  // all-or-nothing reservation outcome of cro_buf
  typedef enum logic [2:0] {
    RESERVE_OK           = 3'd0,
    RESERVE_POOL_EMPTY   = 3'd1,
    RESERVE_QUOTA        = 3'd2,
    RESERVE_NODES_EMPTY  = 3'd3,
    RESERVE_ARRAYS_EMPTY = 3'd4
  } reserve_e;

  localparam int RESERVE_BLOCKS_W = 6;
  localparam int RESERVE_NODES_W = 3;

  // per-beat metadata on the ring read-out payload streams
  typedef struct packed {
    flow_id_t   flow_id;
    logic       dir;
    seq_t       offset;
    frame_len_t length;
    plan_t      plan;
    logic       gap;
    logic       end_of_stream;
    logic       abort;
  } pay_meta_t;

  localparam int PAY_META_W = $bits(pay_meta_t);

  // unit status read back through cro_csr
  typedef struct packed {
    logic                 table_ready;
    logic [STASH_W:0]     stash_used;
    logic [BLOCK_PTR_W:0] free_blocks;
    logic [21:0]          free_nodes;
    logic                 pressure;
    logic [HANDLE_W:0]    free_handles;
    logic [SEG_PTR_W:0]   free_seg_arrays;
    logic [12:0]          frag_used;
  } status_t;

  // dram clients of cro_mem, highest priority first
  typedef enum logic [3:0] {
    CLIENT_FCACHE       = 4'd0,
    CLIENT_TABLE        = 4'd1,
    CLIENT_CONTEXT      = 4'd2,
    CLIENT_DRAIN0       = 4'd3,
    CLIENT_DRAIN1       = 4'd4,
    CLIENT_SEG          = 4'd5,
    CLIENT_STORE0       = 4'd6,
    CLIENT_STORE1       = 4'd7,
    CLIENT_FRAG         = 4'd8,
    CLIENT_BLOCK_STACK  = 4'd9,
    CLIENT_SEG_STACK    = 4'd10,
    CLIENT_HANDLE_STACK = 4'd11,
    CLIENT_SWEEP        = 4'd12
  } mem_client_e;

  localparam int MEM_CLIENTS = 13;

  // scanner-side beat kinds
  typedef enum logic [1:0] {
    BEAT_DATA    = 2'd0,
    BEAT_CONTEXT = 2'd1,
    BEAT_REPLAY  = 2'd2
  } beat_kind_e;

  // tuser of the pass-through streams
  typedef struct packed {
    logic     flow_valid;
    flow_id_t flow_id;
    logic     dir;
    reason_e  reason;
  } pt_user_t;

  localparam int PT_USER_W = $bits(pt_user_t);

  // tuser of the scanner lanes
  typedef struct packed {
    flow_id_t   flow_id;
    logic       dir;
    seq_t       offset;
    logic       gap;
    beat_kind_e kind;
    logic       fresh;
    logic       end_of_stream;
    logic       abort;
  } scan_user_t;

  localparam int SCAN_USER_W = $bits(scan_user_t);

  // tuser of the context return streams
  typedef struct packed {
    flow_id_t flow_id;
    logic     dir;
  } ctx_user_t;

  localparam int CTX_USER_W = $bits(ctx_user_t);

  // event sources of cro_csr
  localparam int EVENT_SOURCE_COUNT = 8;
  localparam int EVENT_PARSE0 = 0;
  localparam int EVENT_PIPE = 2;
  localparam int EVENT_SEG = 3;
  localparam int EVENT_FRAG = 4;
  localparam int EVENT_AGE = 5;
  localparam int EVENT_EMIT = 6;
  localparam int EVENT_BUF = 7;

  // cro_age pulses counted in statistics
  localparam int AGE_PULSES = 3;
  localparam int AGE_BUCKET_READ = 0;
  localparam int AGE_PROBE_SENT = 1;
  localparam int AGE_FLUSH_SENT = 2;

  // request slots of the lookup arbiter
  localparam int REQUEST_SLOTS = 6;
  localparam int REQUEST_FRAG = 0;
  localparam int REQUEST_DRAIN0 = 1;
  localparam int REQUEST_AGE_PROBE = 3;
  localparam int REQUEST_AGE_FLUSH = 4;
  localparam int REQUEST_SEG_FLUSH = 5;

  // csr bus
  localparam int CSR_ADDR_W = 16;
  localparam int CSR_DATA_W = 32;

  // configuration distributed from cro_csr
  typedef struct packed {
    logic                               enable;
    logic                               midstream_pickup;
    logic                               replay_mode;
    logic [6:0]                         replay_length;
    logic [4:0]                         bucket_log2;
    logic [4:0]                         seg_array_log2;
    logic [BLOCK_PTR_W:0]               pool_blocks;
    logic [21:0]                        node_count;
    logic [HANDLE_W:0]                  handle_count;
    mem_addr_t                          base_flow_table;
    mem_addr_t                          base_block_pool;
    mem_addr_t                          base_link_table;
    mem_addr_t                          base_node_stack;
    mem_addr_t                          base_block_stack;
    mem_addr_t                          base_seg_array;
    mem_addr_t                          base_seg_stack;
    mem_addr_t                          base_handle_stack;
    mem_addr_t                          base_context;
    mem_addr_t                          base_frag;
    hash_key_t                          hash_key1;
    hash_key_t                          hash_key2;
    hash_key_t                          hash_key_index;
    digest_key_t                        digest_key;
    logic [31:0]                        tick_cycles;
    time_t                              idle_timeout;
    time_t                              half_open_timeout;
    time_t                              close_timeout;
    time_t                              frag_timeout;
    logic [BLOCK_PTR_W:0]               dir_quota_blocks;
    logic [BLOCK_PTR_W:0]               low_watermark;
    logic [BLOCK_PTR_W:0]               high_watermark;
    logic [15:0]                        sweep_interval;
    logic [15:0]                        quantum_bytes;
    policy_e                            default_policy;
    policy_entry_t [POLICY_ENTRIES-1:0] policy_table;
    logic [7:0]                         event_threshold;
  } cfg_t;

endpackage
