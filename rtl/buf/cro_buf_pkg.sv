package cro_buf_pkg;

  // reservation clients
  localparam int RESERVERS = 2;
  localparam int RESERVER_SEG = 0;
  localparam int RESERVER_FRAG = 1;

  // free ports
  localparam int FREE_PORTS = 4;
  localparam int FREE_SEG = 0;
  localparam int FREE_FRAG = 1;
  localparam int FREE_DRAIN0 = 2;

  // refusal counters on the stat port
  localparam int BUF_STATS = 4;
  localparam int BUF_STAT_QUOTA = 0;
  localparam int BUF_STAT_POOL_EMPTY = 1;
  localparam int BUF_STAT_NODES_EMPTY = 2;
  localparam int BUF_STAT_ARRAYS_EMPTY = 3;

  // tags on the shared segment-stack client
  localparam int TAG_ARRAY_STACK = 0;
  localparam int TAG_NODE_STACK = 1;
  localparam int TAG_BLOCK_STACK = 0;

  // detail of EVENT_POOL_EMPTY
  localparam logic [1:0] POOL_DETAIL_BLOCKS = 2'd0;
  localparam logic [1:0] POOL_DETAIL_NODES = 2'd1;

  // pressure marks of the index nodes and segment arrays, 1/16 and 1/8 of the count
  localparam int MARK_LOW_SHIFT = 4;
  localparam int MARK_HIGH_SHIFT = 3;

endpackage
