package cro_fcache_pkg;
  import cro_pkg::*;

  localparam int QUEUE_SLOTS = 128;
  localparam int QUEUE_W = $clog2(QUEUE_SLOTS);
  localparam int CREDIT_OUT_W = 8;
  localparam int PIPE_W = 3;
  localparam int WB_ENTRIES = 8;
  localparam int WB_W = $clog2(WB_ENTRIES);
  localparam int WRITE_QUEUE = 8;
  // Admission stops at this many queued writes. The operations still in flight can add five
  // more to a queue of eight, because stage A then waits and the reads stop a cycle later.
  localparam int WRITE_QUEUE_HIGH = 3;
  localparam int INFLIGHT = 32;
  localparam int INFLIGHT_W = $clog2(INFLIGHT);
  // a displacement chain may pin the mover and every victim at once
  localparam int PINS = MAX_DISPLACEMENTS + 1;
  localparam int HOME_W = $bits(home_t);

  typedef logic [FCACHE_WAYS-1:0] way_mask_t;
  typedef logic [1:0] way_t;

  // a request waiting in a miss entry
  typedef struct packed {
    source_e  source;
    logic     port;
    slot_t    slot;
    logic     create;
    ctl_req_t ctl;
  } queued_t;

  localparam int QUEUED_W = $bits(queued_t);

  typedef enum logic [2:0] {
    M_FREE,
    M_WBWAIT,
    M_LOOKUP,
    M_FILLED,
    M_REPLAY,
    M_NOREC
  } miss_state_e;

  typedef enum logic [1:0] {
    OP_LOOKUP,
    OP_INSTALL,
    OP_REHOME,
    OP_DROP
  } op_kind_e;

  // one operation in the tag and data pipeline
  typedef struct packed {
    op_kind_e          kind;
    fcache_set_t       set;
    flow_key_t         key;
    bucket_t           bucket1;
    bucket_t           bucket2;
    logic              replay;
    lookup_e           status;
    logic [MISS_W-1:0] entry;
    home_t             home_from;
    home_t             home_to;
    way_t              way;
    logic              counted;
  } op_t;

  function automatic logic may_create(source_e source, logic syn, logic ack, logic midstream);
    logic packet;
    packet = source == SOURCE_PORT0 || source == SOURCE_PORT1 || source == SOURCE_FRAG;
    return packet && ((syn && !ack) || midstream);
  endfunction

endpackage
