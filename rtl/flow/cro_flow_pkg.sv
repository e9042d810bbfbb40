package cro_flow_pkg;
  import cro_pkg::*;

  // hazard table and parking
  localparam int HAZARD_ENTRIES = 32;
  localparam int HAZARD_W = $clog2(HAZARD_ENTRIES);
  localparam int PARK_SLOTS = 32;
  localparam int PARK_W = $clog2(PARK_SLOTS);

  // dispatch queue behind tcpst
  localparam int TCPST_LATENCY = 5;
  localparam int DISPATCH_DEPTH = 16;
  localparam int SPACE_W = $clog2(DISPATCH_DEPTH + 1);

  // reassembled datagrams in the pipeline at a time
  localparam int FRAG_HELD = 4;
  localparam int FRAG_HELD_W = $clog2(FRAG_HELD);

  // miss credit reported by the cache
  localparam int CREDIT_W = 8;

  // handle stack entries are whole flow ids
  localparam int HANDLE_PTR_W = FLOW_ID_W;
  localparam int HANDLE_MARGIN = 3;

  // table engine
  localparam int LOOKUPS = 8;
  localparam int LOOKUP_W = $clog2(LOOKUPS);

  // displacement chains: the mover's two buckets, one bucket per victim and the buckets
  // probed for the next victim are locked
  localparam int CHAIN_MAX = 8;
  localparam int CHAIN_W = $clog2(CHAIN_MAX + 1);
  localparam int PROBES = 2 * BUCKET_WAYS;
  localparam int LOCKS = 2 + CHAIN_MAX + PROBES;

  // what travels beside a pipe_req_t between the arbiter and the cache
  typedef struct packed {
    logic                replay;
    lookup_e             status;
    logic                owned;
    logic [HAZARD_W-1:0] entry;
  } req_meta_t;

  // a parked or replayed request, without its descriptor
  typedef struct packed {
    req_meta_t meta;
    source_e   source;
    logic      port;
    slot_t     slot;
    ctl_req_t  ctl;
  } token_t;

  localparam int TOKEN_W = $bits(token_t);

  function automatic logic is_port(source_e source);
    return source == SOURCE_PORT0 || source == SOURCE_PORT1;
  endfunction

  // a reassembled datagram brings its key, direction and sequence number in ctl
  function automatic pipe_req_t build_req(source_e source, logic port, slot_t slot, desc_t desc,
                                          ctl_req_t ctl);
    pipe_req_t req;
    req        = '0;
    req.source = source;
    req.port   = port;
    req.slot   = slot;
    if (is_port(source)) begin
      req.key  = desc.key;
      req.desc = desc;
    end else begin
      // a reassembled datagram also brings the packet fields of its descriptor
      if (source == SOURCE_FRAG) begin
        req.port = desc.port;
        req.desc = desc;
      end
      req.key      = ctl.key;
      req.ctl      = ctl;
      req.desc.key = ctl.key;
      req.desc.dir = ctl.dir;
      req.desc.seq = ctl.seq;
    end
    return req;
  endfunction

  function automatic mem_addr_t record_addr(mem_addr_t base, bucket_t bucket,
                                            logic [WAY_W-1:0] way);
    return base + (mem_addr_t'(bucket) << 8) + (mem_addr_t'(way) << 6);
  endfunction

endpackage
