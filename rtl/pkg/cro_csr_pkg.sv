package cro_csr_pkg;

  typedef logic [15:0] csr_addr_t;
  typedef logic [31:0] csr_word_t;

  // identification and control
  localparam csr_addr_t CSR_ID = 16'h0000;
  localparam csr_addr_t CSR_CTRL = 16'h0004;
  localparam csr_addr_t CSR_STATUS = 16'h0008;
  localparam csr_addr_t CSR_SCAN = 16'h000C;
  localparam csr_addr_t CSR_INT_STATUS = 16'h0010;
  localparam csr_addr_t CSR_INT_MASK = 16'h0014;
  localparam csr_addr_t CSR_INT_CLEAR = 16'h0018;

  localparam csr_word_t CSR_ID_RESET = 32'h4352_0100;
  localparam csr_word_t CSR_CTRL_RESET = 32'h0000_0000;
  localparam csr_word_t CSR_STATUS_RESET = 32'h0000_0000;
  localparam csr_word_t CSR_SCAN_RESET = 32'h0000_4000;
  localparam csr_word_t CSR_INT_STATUS_RESET = 32'h0000_0000;
  localparam csr_word_t CSR_INT_MASK_RESET = 32'h0000_000F;

  localparam int CSR_ID_VERSION_LSB = 0;
  localparam int CSR_ID_VERSION_W = 16;
  localparam int CSR_ID_MAGIC_LSB = 16;
  localparam int CSR_ID_MAGIC_W = 16;

  localparam int CSR_CTRL_ENABLE_LSB = 0;
  localparam int CSR_CTRL_MIDSTREAM_LSB = 1;

  localparam int CSR_STATUS_READY_LSB = 0;
  localparam int CSR_STATUS_CLEARING_LSB = 1;
  localparam int CSR_STATUS_LOCKED_LSB = 2;
  localparam int CSR_STATUS_PRESSURE_LSB = 3;

  localparam int CSR_SCAN_MODE_LSB = 0;
  localparam int CSR_SCAN_REPLAY_LENGTH_LSB = 8;
  localparam int CSR_SCAN_REPLAY_LENGTH_W = 7;
  localparam int CSR_SCAN_REPLAY_LENGTH_MIN = 1;
  localparam int CSR_SCAN_REPLAY_LENGTH_MAX = 64;

  // interrupt sources, same positions in status, mask and clear
  localparam int CSR_INT_EVENT_LSB = 0;
  localparam int CSR_INT_OVERFLOW_LSB = 1;
  localparam int CSR_INT_PRESSURE_LSB = 2;
  localparam int CSR_INT_READY_LSB = 3;
  localparam int CSR_INT_W = 4;

  // sizes, locked once enabled
  localparam csr_addr_t CSR_TABLE_SIZE = 16'h0040;
  localparam csr_addr_t CSR_SEG_ARRAYS = 16'h0044;
  localparam csr_addr_t CSR_POOL_BLOCKS = 16'h0048;
  localparam csr_addr_t CSR_HANDLE_COUNT = 16'h004C;
  localparam csr_addr_t CSR_NODE_COUNT = 16'h0050;

  localparam csr_word_t CSR_TABLE_SIZE_RESET = 32'd10;
  localparam csr_word_t CSR_SEG_ARRAYS_RESET = 32'd10;
  localparam csr_word_t CSR_POOL_BLOCKS_RESET = 32'd4096;
  localparam csr_word_t CSR_HANDLE_COUNT_RESET = 32'd4096;
  localparam csr_word_t CSR_NODE_COUNT_RESET = 32'd4096;

  localparam int CSR_TABLE_SIZE_W = 5;
  localparam int CSR_TABLE_SIZE_MIN = 10;
  localparam int CSR_TABLE_SIZE_MAX = 20;
  localparam int CSR_SEG_ARRAYS_W = 5;
  localparam int CSR_SEG_ARRAYS_MIN = 4;
  localparam int CSR_SEG_ARRAYS_MAX = 18;
  localparam int CSR_POOL_BLOCKS_W = 24;
  localparam int CSR_POOL_BLOCKS_MIN = 256;
  localparam int CSR_POOL_BLOCKS_MAX = 1 << 23;
  localparam int CSR_HANDLE_COUNT_W = 23;
  localparam int CSR_HANDLE_COUNT_MIN = 64;
  localparam int CSR_HANDLE_COUNT_MAX = 1 << 22;
  localparam int CSR_NODE_COUNT_W = 22;
  localparam int CSR_NODE_COUNT_MIN = 64;
  localparam int CSR_NODE_COUNT_MAX = 1 << 21;

  // region bases, locked once enabled
  localparam csr_addr_t CSR_FLOW_TABLE_BASE_LO = 16'h0080;
  localparam csr_addr_t CSR_FLOW_TABLE_BASE_HI = 16'h0084;
  localparam csr_addr_t CSR_BLOCK_POOL_BASE_LO = 16'h0088;
  localparam csr_addr_t CSR_BLOCK_POOL_BASE_HI = 16'h008C;
  localparam csr_addr_t CSR_LINK_TABLE_BASE_LO = 16'h0090;
  localparam csr_addr_t CSR_LINK_TABLE_BASE_HI = 16'h0094;
  localparam csr_addr_t CSR_BLOCK_STACK_BASE_LO = 16'h0098;
  localparam csr_addr_t CSR_BLOCK_STACK_BASE_HI = 16'h009C;
  localparam csr_addr_t CSR_SEG_ARRAY_BASE_LO = 16'h00A0;
  localparam csr_addr_t CSR_SEG_ARRAY_BASE_HI = 16'h00A4;
  localparam csr_addr_t CSR_SEG_STACK_BASE_LO = 16'h00A8;
  localparam csr_addr_t CSR_SEG_STACK_BASE_HI = 16'h00AC;
  localparam csr_addr_t CSR_HANDLE_STACK_BASE_LO = 16'h00B0;
  localparam csr_addr_t CSR_HANDLE_STACK_BASE_HI = 16'h00B4;
  localparam csr_addr_t CSR_CONTEXT_BASE_LO = 16'h00B8;
  localparam csr_addr_t CSR_CONTEXT_BASE_HI = 16'h00BC;
  localparam csr_addr_t CSR_FRAG_BASE_LO = 16'h00C0;
  localparam csr_addr_t CSR_FRAG_BASE_HI = 16'h00C4;
  localparam csr_addr_t CSR_NODE_STACK_BASE_LO = 16'h00C8;
  localparam csr_addr_t CSR_NODE_STACK_BASE_HI = 16'h00CC;

  localparam csr_word_t CSR_BASE_RESET = 32'h0000_0000;
  localparam int CSR_BASE_LO_LSB = 12;
  localparam int CSR_BASE_LO_W = 20;
  localparam int CSR_BASE_HI_LSB = 0;
  localparam int CSR_BASE_HI_W = 8;
  localparam int CSR_BASES = 10;

  // keyed hash keys, word 0 holds bits 31:0, locked once enabled
  localparam csr_addr_t CSR_HASH_KEY1 = 16'h0100;
  localparam csr_addr_t CSR_HASH_KEY2 = 16'h0120;
  localparam csr_addr_t CSR_INDEX_KEY = 16'h0140;
  localparam csr_addr_t CSR_DIGEST_KEY = 16'h0160;

  localparam csr_word_t CSR_KEY_RESET = 32'h0000_0000;
  localparam int CSR_HASH_KEY_WORDS = 6;
  localparam int CSR_DIGEST_KEY_WORDS = 12;

  // time base, timeouts and limits
  localparam csr_addr_t CSR_TICK_CYCLES = 16'h0200;
  localparam csr_addr_t CSR_IDLE_TIMEOUT = 16'h0204;
  localparam csr_addr_t CSR_HALF_OPEN_TIMEOUT = 16'h0208;
  localparam csr_addr_t CSR_CLOSE_TIMEOUT = 16'h020C;
  localparam csr_addr_t CSR_FRAG_TIMEOUT = 16'h0210;
  localparam csr_addr_t CSR_SWEEP_INTERVAL = 16'h0214;
  localparam csr_addr_t CSR_EMIT_QUANTUM = 16'h0218;
  localparam csr_addr_t CSR_DIR_QUOTA = 16'h021C;
  localparam csr_addr_t CSR_LOW_WATERMARK = 16'h0220;
  localparam csr_addr_t CSR_HIGH_WATERMARK = 16'h0224;

  localparam csr_word_t CSR_TICK_CYCLES_RESET = 32'd384000;
  localparam csr_word_t CSR_IDLE_TIMEOUT_RESET = 32'd300000;
  localparam csr_word_t CSR_HALF_OPEN_TIMEOUT_RESET = 32'd30000;
  localparam csr_word_t CSR_CLOSE_TIMEOUT_RESET = 32'd10000;
  localparam csr_word_t CSR_FRAG_TIMEOUT_RESET = 32'd30000;
  localparam csr_word_t CSR_SWEEP_INTERVAL_RESET = 32'd256;
  localparam csr_word_t CSR_EMIT_QUANTUM_RESET = 32'd1024;
  localparam csr_word_t CSR_DIR_QUOTA_RESET = 32'd512;
  localparam csr_word_t CSR_LOW_WATERMARK_RESET = 32'd256;
  localparam csr_word_t CSR_HIGH_WATERMARK_RESET = 32'd512;

  localparam int CSR_TIMEOUT_W = 23;
  localparam int CSR_SWEEP_INTERVAL_W = 16;
  localparam int CSR_EMIT_QUANTUM_W = 16;
  localparam int CSR_EMIT_QUANTUM_MIN = 64;
  localparam int CSR_DIR_QUOTA_W = 24;
  localparam int CSR_DIR_QUOTA_MIN = 1;
  localparam int CSR_DIR_QUOTA_MAX = 961;
  localparam int CSR_WATERMARK_W = 24;

  // overlap policy
  localparam csr_addr_t CSR_POLICY_DEFAULT = 16'h0300;
  localparam csr_addr_t CSR_POLICY_TABLE = 16'h0400;
  localparam csr_addr_t CSR_POLICY_STRIDE = 16'h0020;
  localparam csr_addr_t CSR_POLICY_PREFIX = 16'h0000;
  localparam csr_addr_t CSR_POLICY_CONTROL = 16'h0010;

  localparam csr_word_t CSR_POLICY_DEFAULT_RESET = 32'h0000_0000;
  localparam csr_word_t CSR_POLICY_RESET = 32'h0000_0000;

  localparam int CSR_POLICY_PREFIX_WORDS = 4;
  localparam int CSR_POLICY_LENGTH_LSB = 0;
  localparam int CSR_POLICY_LENGTH_W = 8;
  localparam int CSR_POLICY_LAST_WINS_LSB = 8;
  localparam int CSR_POLICY_IPV6_LSB = 30;
  localparam int CSR_POLICY_VALID_LSB = 31;
  localparam int CSR_POLICY_IPV4_LENGTH_MAX = 32;
  localparam int CSR_POLICY_IPV6_LENGTH_MAX = 128;

  // event queue
  localparam csr_addr_t CSR_EVENT_POP = 16'h0600;
  localparam csr_addr_t CSR_EVENT_SEQ = 16'h0604;
  localparam csr_addr_t CSR_EVENT_FLOW = 16'h0608;
  localparam csr_addr_t CSR_EVENT_INFO = 16'h060C;
  localparam csr_addr_t CSR_EVENT_COUNT = 16'h0610;
  localparam csr_addr_t CSR_EVENT_THRESHOLD = 16'h0614;

  localparam csr_word_t CSR_EVENT_RESET = 32'h0000_0000;
  localparam csr_word_t CSR_EVENT_THRESHOLD_RESET = 32'h0000_0000;

  localparam int CSR_EVENT_DEPTH = 256;
  localparam int CSR_EVENT_COUNT_W = 9;
  localparam int CSR_EVENT_POP_COUNT_LSB = 0;
  localparam int CSR_EVENT_POP_COUNT_W = 9;
  localparam int CSR_EVENT_POP_VALID_LSB = 31;
  localparam int CSR_EVENT_THRESHOLD_W = 8;
  localparam int CSR_EVENT_FLOW_HANDLE_LSB = 0;
  localparam int CSR_EVENT_FLOW_HANDLE_W = 22;
  localparam int CSR_EVENT_FLOW_GEN_LSB = 22;
  localparam int CSR_EVENT_FLOW_GEN_W = 10;
  localparam int CSR_EVENT_DETAIL_LSB = 0;
  localparam int CSR_EVENT_DETAIL_W = 26;
  localparam int CSR_EVENT_DIR_LSB = 26;
  localparam int CSR_EVENT_KIND_LSB = 27;
  localparam int CSR_EVENT_KIND_W = 5;

  // statistics, low word at +0 latches the high word read at +4
  localparam csr_addr_t CSR_STATS = 16'h1000;
  localparam csr_addr_t CSR_STATS_STRIDE = 16'h0008;
  localparam csr_addr_t CSR_STATS_HI = 16'h0004;
  localparam csr_addr_t CSR_MAP_END = 16'h1200;

  localparam int STATS = 64;
  localparam int STAT_W = $clog2(STATS);

  typedef enum logic [STAT_W-1:0] {
    STAT_REASON_NONE          = 6'd0,
    STAT_REASON_NON_TCP       = 6'd1,
    STAT_REASON_MAC_ERROR     = 6'd2,
    STAT_REASON_IP_CHECKSUM   = 6'd3,
    STAT_REASON_TCP_CHECKSUM  = 6'd4,
    STAT_REASON_MALFORMED     = 6'd5,
    STAT_REASON_UNSUPPORTED   = 6'd6,
    STAT_REASON_FRAGMENT      = 6'd7,
    STAT_REASON_NO_FLOW       = 6'd8,
    STAT_REASON_TABLE_FULL    = 6'd9,
    STAT_REASON_OUT_OF_WINDOW = 6'd10,
    STAT_REASON_PAWS          = 6'd11,
    STAT_REASON_OVERSIZE      = 6'd12,
    STAT_REASON_FLOW_RESET    = 6'd13,
    STAT_REASON_OLD_DATA      = 6'd14,
    STAT_REASON_NO_BUFFER     = 6'd15,
    STAT_REASON_OTHER_LANE    = 6'd16,
    STAT_REASON_RST_INEXACT   = 6'd17,
    STAT_REASON_SEGMENTS_LEFT = 6'd18,
    STAT_FRAG_FRAGMENTS       = 6'd20,
    STAT_FRAG_DATAGRAMS       = 6'd21,
    STAT_FRAG_OVERLAPS        = 6'd22,
    STAT_FRAG_TINY            = 6'd23,
    STAT_FRAG_OVERSIZE        = 6'd24,
    STAT_FRAG_TIMEOUTS        = 6'd25,
    STAT_FRAG_TABLE_FULL      = 6'd26,
    STAT_FRAG_POOL_EMPTY      = 6'd27,
    STAT_FRAG_SECOND_LAST     = 6'd28,
    STAT_FRAG_MALFORMED       = 6'd29,
    STAT_RX_PACKETS0          = 6'd32,
    STAT_RX_PACKETS1          = 6'd33,
    STAT_RX_BYTES0            = 6'd34,
    STAT_RX_BYTES1            = 6'd35,
    STAT_CUT_BYTES0           = 6'd36,
    STAT_CUT_BYTES1           = 6'd37,
    STAT_DELIVERED_BYTES0     = 6'd38,
    STAT_DELIVERED_BYTES1     = 6'd39,
    STAT_FCACHE_HITS          = 6'd40,
    STAT_FCACHE_MISSES        = 6'd41,
    STAT_STASH_OCCUPANCY      = 6'd42,
    STAT_FLOWS_CREATED        = 6'd43,
    STAT_FLOWS_DELETED        = 6'd44,
    STAT_BACKPRESSURE0        = 6'd45,
    STAT_BACKPRESSURE1        = 6'd46,
    STAT_EVENT_OVERFLOWS      = 6'd47,
    STAT_FREE_BLOCKS          = 6'd48,
    STAT_FREE_NODES           = 6'd49,
    STAT_FREE_SEG_ARRAYS      = 6'd50,
    STAT_GAP_BYTES0           = 6'd51,
    STAT_GAP_BYTES1           = 6'd52,
    STAT_AXI_ERRORS0          = 6'd53,
    STAT_AXI_ERRORS1          = 6'd54,
    STAT_SWEEP_BUCKETS        = 6'd61,
    STAT_AGE_PROBES           = 6'd62,
    STAT_PRESSURE_FLUSHES     = 6'd63
  } stat_e;

  localparam int STAT_REASON_BASE = 0;
  localparam int STAT_REASON_SLOTS = 32;
  localparam int STATS_USED = 55;

endpackage
