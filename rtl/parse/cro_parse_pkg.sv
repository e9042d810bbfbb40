package cro_parse_pkg;
  import cro_pkg::*;

  // slots of one port, numbered within the wider slot_t of the descriptors
  localparam int PORT_SLOTS = 128;
  localparam int PORT_SLOT_W = $clog2(PORT_SLOTS);

  typedef logic [PORT_SLOT_W-1:0] port_slot_t;

  // header window
  localparam int HDR_BYTES = 256;
  localparam int HDR_BEATS = HDR_BYTES / BEAT_BYTES;
  localparam int HDR_W = HDR_BYTES * 8;
  localparam int POS_W = 9;
  localparam int IP_END_W = 17;
  localparam int IP_HDR_BYTES = 96;

  typedef logic [HDR_BYTES-1:0][7:0] hdr_buf_t;
  typedef logic [HDR_BYTES-1:0] byte_en_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [IP_END_W-1:0] ip_end_t;

  // ethernet and ip numbers
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] NH_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] NH_ROUTING = 8'd43;
  localparam logic [7:0] NH_FRAGMENT = 8'd44;
  localparam logic [7:0] NH_DEST_OPTIONS = 8'd60;
  localparam int ETH_HDR_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IPV6_HDR_BYTES = 40;
  localparam int TCP_MIN_BYTES = 20;
  localparam logic [7:0] ROUTE_TYPE0 = 8'd0;
  localparam logic [7:0] ROUTE_SEGMENT = 8'd4;

  // ipv6 extension header walk, in 8-byte units behind the fixed header
  localparam int EXT_UNITS = 25;
  localparam int UNIT_W = 5;
  localparam int UNIT_SLOTS = 1 << UNIT_W;
  localparam logic [UNIT_W-1:0] UNIT_BEYOND = 5'd31;
  localparam int WALK_STEPS = 4;
  localparam int L3_WINDOW = IPV6_HDR_BYTES + 8 * EXT_UNITS;

  typedef logic [UNIT_W-1:0] unit_t;

  typedef struct packed {
    logic [7:0] next_header;
    logic [7:0] length;
    logic       offset_nonzero;
    logic       more;
    logic       in_window;
    logic       route_type0;
    logic       route_segment;
    logic       segments_left;
  } ext_unit_t;

  typedef ext_unit_t [UNIT_SLOTS-1:0] ext_table_t;

  typedef struct packed {
    unit_t      unit;
    logic [7:0] next_header;
    logic       hbh_allowed;
    logic       done;
    logic       malformed;
    logic       walked;
    logic       frag_seen;
    unit_t      frag_unit;
    logic       frag_nonzero;
    logic       frag_more;
    logic       route_pending;
    logic       route_final;
    unit_t      route_addr_unit;
  } walk_t;

  typedef enum logic [1:0] {
    L3_OTHER = 2'd0,
    L3_IPV4  = 2'd1,
    L3_IPV6  = 2'd2
  } l3_e;

  // fixed ip header facts carried through the walk
  typedef struct packed {
    l3_e          l3;
    pos_t         l3_start;
    logic         ip_bad;
    logic         jumbo;
    ip_end_t      ip_end;
    logic [3:0]   ihl;
    logic [7:0]   proto;
    logic         v4_fragment;
    logic         v4_first;
    logic [15:0]  v4_ident;
    logic [12:0]  v4_offset;
    logic         v4_more;
    logic [127:0] src;
    logic [127:0] dst;
  } l3_info_t;

  // tcp header and options
  localparam int TCP_BYTES = 60;
  localparam int OPT_BYTES = 40;
  localparam int OPT_POS_W = 6;
  localparam logic [OPT_POS_W-1:0] OPT_NONE = '1;
  localparam int PSEUDO_BYTES = 40;

  typedef logic [OPT_BYTES-1:0][7:0] opt_bytes_t;

  // fixed latency of the side units behind the extract stage
  localparam int CSUM_LATENCY = 4;
  localparam int SIDE_LATENCY = 5;

  // statistics counter indices
  localparam int STAT_PACKETS = 0;
  localparam int STAT_BYTES = 1;
  localparam int STAT_BACKPRESSURE = 2;
  localparam int STAT_REASON_BASE = 3;
  localparam int STAT_COUNT = STAT_REASON_BASE + REASONS;

  // frame end record from ingress
  typedef struct packed {
    port_slot_t  slot;
    ring_ptr_t   ring_start;
    frame_len_t  frame_len;
    logic        mac_error;
    logic        oversize;
    logic [15:0] tail_sum;
  } frame_end_t;

  localparam int FRAME_END_W = $bits(frame_end_t);

  // header fields leaving the extract stage
  typedef struct packed {
    l3_e         l3;
    pos_t        l3_start;
    logic        ip_bad;
    ip_end_t     ip_end;
    reason_e     chain_reason;
    logic        proto_tcp;
    logic        is_fragment;
    logic        first_fragment;
    logic [31:0] ident;
    logic [12:0] frag_offset;
    logic        more;
    pos_t        l4_start;
    logic        tcp_bad;
    logic        route_unknown;
    logic [3:0]  data_offset;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    seq_t        seq;
    seq_t        ack;
    tcp_flags_t  flags;
    logic [15:0] window;
  } hdr_ctx_t;

  // tcp option results
  typedef struct packed {
    logic                bad;
    logic                wscale_present;
    logic [WSCALE_W-1:0] wscale;
    logic                ts_present;
    ts_t                 ts_value;
  } opt_res_t;

  // everything the classify stage needs for one frame
  typedef struct packed {
    hdr_ctx_t    ctx;
    logic [15:0] ip_sum;
    logic [15:0] l4_sum;
    logic [15:0] pseudo_sum;
    opt_res_t    opt;
    flow_key_t   key;
    logic        dir;
    policy_e     policy;
  } parse_res_t;

  localparam int PARSE_RES_W = $bits(parse_res_t);

  // what the slot table does with a parsed frame
  typedef enum logic [1:0] {
    SLOT_DROP   = 2'd0,
    SLOT_BYPASS = 2'd1,
    SLOT_PIPE   = 2'd2,
    SLOT_FRAG   = 2'd3
  } slot_kind_e;

  // per-slot facts the read-out needs
  typedef struct packed {
    ring_ptr_t  ring_start;
    frame_len_t frame_len;
    logic [9:0] payload_start;
    reason_e    reason;
    logic       frag;
    frame_len_t frag_len;
    logic [7:0] frag_l3_len;
    logic [3:0] frag_data_offset;
  } info_t;

  localparam int INFO_W = $bits(info_t);

  typedef struct packed {
    slot_kind_e kind;
    info_t      info;
    desc_t      desc;
  } commit_t;

  // one packet queued for read-out
  typedef struct packed {
    port_slot_t slot;
    ring_ptr_t  ring_start;
    logic [7:0] beats;
    logic [5:0] last_bytes;
    pt_user_t   user;
    logic       has_payload;
    logic       close_only;
    logic       to_store;
    logic       to_frag;
    logic [7:0] pay_first;
    logic [7:0] pay_end;
    logic [5:0] shift;
    logic       flush;
    logic [6:0] final_bytes;
    pay_meta_t  meta;
  } pkt_ctx_t;

  localparam int PKT_CTX_W = $bits(pkt_ctx_t);

  // control travelling with one ring beat
  typedef struct packed {
    logic       last;
    logic [6:0] bytes;
    pt_user_t   user;
    logic       pay_emit;
    logic       pay_final;
    logic       pay_close;
    logic       flush_after;
    logic       to_store;
    logic       to_frag;
    logic [5:0] shift;
    logic [6:0] final_bytes;
    pay_meta_t  meta;
  } beat_ctl_t;

  localparam int BEAT_CTL_W = $bits(beat_ctl_t);

  // big-endian 16-bit field of a byte array
  function automatic logic [15:0] be16(input logic [7:0] high, input logic [7:0] low);
    return {high, low};
  endfunction

  // keep mask for a count of leading bytes
  function automatic keep_t keep_of(input logic [6:0] bytes);
    keep_t keep;
    for (int i = 0; i < KEEP_W; i++) begin
      keep[i] = 7'(unsigned'(i)) < bytes;
    end
    return keep;
  endfunction

  // ones-complement fold of a 32-bit sum
  function automatic logic [15:0] fold32(input logic [31:0] sum);
    logic [16:0] partial;
    partial = {1'b0, sum[15:0]} + {1'b0, sum[31:16]};
    partial = {1'b0, partial[15:0]} + {16'b0, partial[16]};
    return partial[15:0];
  endfunction

  // ones-complement add of two folded sums
  function automatic logic [15:0] add16(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] partial;
    partial = {1'b0, a} + {1'b0, b};
    return partial[15:0] + {15'b0, partial[16]};
  endfunction

endpackage
