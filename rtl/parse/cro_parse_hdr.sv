module cro_parse_hdr
  import cro_pkg::*;
  import cro_parse_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  hdr_buf_t                           in_buf,
    output logic                               out_valid,
    output hdr_ctx_t                           out_ctx,
    output hdr_buf_t                           out_buf,
    output byte_en_t                           out_l4_en,
    output logic       [IP_HDR_BYTES-1:0]      out_ip_en,
    output logic       [PSEUDO_BYTES-1:0][7:0] out_pseudo,
    output opt_bytes_t                         out_opt,
    output logic       [   OPT_POS_W-1:0]      out_opt_len,
    output logic                               out_is_ipv6,
    output logic       [           127:0]      out_src_addr,
    output logic       [           127:0]      out_dst_addr
);

  // stage s1: ethernet and vlan tags
  logic s1_valid;
  hdr_buf_t s1_buf;
  logic [1:0] s1_tags;
  logic [15:0] s1_type;

  always_ff @(posedge clk) begin
    logic [15:0] type0;
    logic [15:0] type1;
    logic [15:0] type2;
    logic tag1;
    logic tag2;
    type0 = be16(in_buf[12], in_buf[13]);
    type1 = be16(in_buf[16], in_buf[17]);
    type2 = be16(in_buf[20], in_buf[21]);
    tag1  = type0 == TPID_CTAG || type0 == TPID_STAG;
    tag2  = tag1 && (type1 == TPID_CTAG || type1 == TPID_STAG);
    s1_buf  <= in_buf;
    s1_tags <= {tag2, tag1 && !tag2};
    s1_type <= tag2 ? type2 : (tag1 ? type1 : type0);
  end

  // stage s2: fixed ip header fields and the extension unit table
  logic s2_valid;
  hdr_buf_t s2_buf;
  l3_info_t s2_info;
  ext_table_t s2_table;
  logic [L3_WINDOW-1:0][7:0] l3w;
  pos_t l3_start;

  always_comb begin
    for (int i = 0; i < L3_WINDOW; i++) begin
      case (s1_tags)
        2'b01:   l3w[i] = (i + 18 < HDR_BYTES) ? s1_buf[(i+18)%HDR_BYTES] : 8'h00;
        2'b10:   l3w[i] = (i + 22 < HDR_BYTES) ? s1_buf[(i+22)%HDR_BYTES] : 8'h00;
        default: l3w[i] = (i + 14 < HDR_BYTES) ? s1_buf[(i+14)%HDR_BYTES] : 8'h00;
      endcase
    end
    case (s1_tags)
      2'b01:   l3_start = POS_W'(ETH_HDR_BYTES + VLAN_BYTES);
      2'b10:   l3_start = POS_W'(ETH_HDR_BYTES + 2 * VLAN_BYTES);
      default: l3_start = POS_W'(ETH_HDR_BYTES);
    endcase
  end

  always_ff @(posedge clk) begin
    logic [3:0] version;
    logic [3:0] ihl;
    logic [15:0] total_len;
    logic [13:0] frag_field;
    logic [15:0] payload_len;
    logic ip4;
    logic ip6;
    version = l3w[0][7:4];
    ihl = l3w[0][3:0];
    total_len = be16(l3w[2], l3w[3]);
    frag_field = {l3w[6][5:0], l3w[7]};
    payload_len = be16(l3w[4], l3w[5]);
    ip4 = s1_type == ETH_IPV4;
    ip6 = s1_type == ETH_IPV6;

    s2_buf <= s1_buf;
    s2_info.l3 <= ip4 ? L3_IPV4 : (ip6 ? L3_IPV6 : L3_OTHER);
    s2_info.l3_start <= l3_start;
    s2_info.ihl <= ihl;
    if (ip4) begin
      s2_info.jumbo <= 1'b0;
      s2_info.ip_bad <= version != 4'd4 || ihl < 4'd5 || total_len < {10'b0, ihl, 2'b00};
      s2_info.ip_end <= IP_END_W'(l3_start) + IP_END_W'(total_len);
      s2_info.proto <= l3w[9];
      s2_info.src <= {96'b0, l3w[12], l3w[13], l3w[14], l3w[15]};
      s2_info.dst <= {96'b0, l3w[16], l3w[17], l3w[18], l3w[19]};
    end else begin
      s2_info.jumbo <= payload_len == '0;
      s2_info.ip_bad <= version != 4'd6;
      s2_info.ip_end <= IP_END_W'(l3_start) + IPV6_HDR_BYTES[IP_END_W-1:0] + IP_END_W'(payload_len);
      s2_info.proto <= l3w[6];
      for (int i = 0; i < 16; i++) begin
        s2_info.src[8*(15-i)+:8] <= l3w[8+i];
        s2_info.dst[8*(15-i)+:8] <= l3w[24+i];
      end
    end
    s2_info.v4_more <= frag_field[13];
    s2_info.v4_offset <= frag_field[12:0];
    s2_info.v4_fragment <= frag_field[13] || frag_field[12:0] != '0;
    s2_info.v4_first <= frag_field[12:0] == '0;
    s2_info.v4_ident <= be16(l3w[4], l3w[5]);

    s2_table <= '0;
    for (int u = 0; u < EXT_UNITS; u++) begin
      s2_table[u].next_header <= l3w[IPV6_HDR_BYTES+8*u];
      s2_table[u].length <= l3w[IPV6_HDR_BYTES+8*u+1];
      s2_table[u].offset_nonzero <= {l3w[IPV6_HDR_BYTES+8*u+2], l3w[IPV6_HDR_BYTES+8*u+3][7:3]} != '0;
      s2_table[u].more <= l3w[IPV6_HDR_BYTES+8*u+3][0];
      s2_table[u].route_type0 <= l3w[IPV6_HDR_BYTES+8*u+2] == ROUTE_TYPE0;
      s2_table[u].route_segment <= l3w[IPV6_HDR_BYTES+8*u+2] == ROUTE_SEGMENT;
      s2_table[u].segments_left <= l3w[IPV6_HDR_BYTES+8*u+3] != '0;
      s2_table[u].in_window <= l3_start + POS_W'(unsigned'(IPV6_HDR_BYTES + 8 * u + 8)) <= HDR_BYTES[POS_W-1:0];
    end
  end

  // stages w1 and w2: extension header walk
  function automatic logic is_ext(input logic [7:0] nh, input logic hbh_allowed);
    return (nh == NH_HOP_BY_HOP && hbh_allowed) || nh == NH_ROUTING || nh == NH_DEST_OPTIONS
        || nh == NH_FRAGMENT;
  endfunction

  function automatic walk_t walk_step(input walk_t w, input ext_table_t table_in);
    walk_t n;
    ext_unit_t e;
    logic [8:0] reach;
    unit_t last_address;
    n = w;
    e = table_in[w.unit];
    reach = 9'(w.unit) + 9'(e.length) + 9'd1;

    // a header that reaches past unit 31 fails the window check, so the address unit can wrap
    last_address = w.unit + {e.length[UNIT_W-1:1], 1'b0} - 1'b1;
    if (!w.done) begin
      if (!is_ext(w.next_header, w.hbh_allowed)) begin
        n.done = 1'b1;
      end else if (!e.in_window) begin
        n.done = 1'b1;
        n.malformed = 1'b1;
      end else begin
        n.next_header = e.next_header;
        n.hbh_allowed = 1'b0;
        n.walked = 1'b1;
        if (w.next_header == NH_FRAGMENT) begin
          n.unit = w.unit + 1'b1;
          n.frag_seen = 1'b1;
          n.frag_unit = w.unit;
          n.frag_nonzero = e.offset_nonzero;
          n.frag_more = e.more;
          n.done = e.offset_nonzero;
        end else begin
          n.unit = (reach > 9'(UNIT_BEYOND)) ? UNIT_BEYOND : UNIT_W'(reach);
        end

        // final destination of a routing header, the last of the chain counting
        if (w.next_header == NH_ROUTING) begin
          n.route_pending = e.segments_left;
          n.route_final = (e.route_type0 || e.route_segment) && e.length >= 8'd2;
          n.route_addr_unit = e.route_segment ? w.unit + 1'b1 : last_address;
        end
      end
    end
    return n;
  endfunction

  function automatic walk_t walk_steps(input walk_t w, input ext_table_t table_in);
    walk_t n;
    n = w;
    for (int step = 0; step < WALK_STEPS; step++) begin
      n = walk_step(n, table_in);
    end
    return n;
  endfunction

  walk_t walk_start;
  logic w1_valid;
  walk_t w1_state;
  hdr_buf_t w1_buf;
  l3_info_t w1_info;
  ext_table_t w1_table;
  logic w2_valid;
  walk_t w2_state;
  hdr_buf_t w2_buf;
  l3_info_t w2_info;

  always_comb begin
    walk_start = '0;
    walk_start.next_header = s2_info.proto;
    walk_start.hbh_allowed = 1'b1;
    walk_start.done = s2_info.l3 != L3_IPV6;
  end

  always_ff @(posedge clk) begin
    w1_state <= walk_steps(walk_start, s2_table);
    w1_buf   <= s2_buf;
    w1_info  <= s2_info;
    w1_table <= s2_table;
    w2_state <= walk_steps(w1_state, w1_table);
    w2_buf   <= w1_buf;
    w2_info  <= w1_info;
  end

  // stage x: chain result, tcp header and checksum ranges
  walk_t walk;
  hdr_buf_t x_buf;
  logic is_v4;
  logic is_v6;
  pos_t ext_end;
  pos_t l4_start;
  ip_end_t bound;
  logic [TCP_BYTES-1:0][7:0] tcp;
  logic [HDR_W-1:0] shifted;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // next header, length and the reserved bits of the fragment header are not needed here
  logic [63:0] frag_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  pos_t frag_pos;
  logic [3:0] data_offset;
  reason_e chain_reason;
  logic proto_tcp;
  logic is_fragment;
  logic first_fragment;
  logic tcp_bad;
  logic [15:0] tcp_len;
  logic [7:0] final_nh;
  pos_t route_pos;
  logic [127:0] route_bytes;
  logic use_route_dst;

  assign walk = w2_state;
  assign x_buf = w2_buf;
  assign is_v4 = w2_info.l3 == L3_IPV4;
  assign is_v6 = w2_info.l3 == L3_IPV6;
  assign ext_end = w2_info.l3_start + IPV6_HDR_BYTES[POS_W-1:0] + {1'b0, walk.unit, 3'b000};
  assign l4_start = is_v4 ? w2_info.l3_start + {3'b0, w2_info.ihl, 2'b00} : ext_end;
  assign bound = w2_info.ip_end < HDR_BYTES[IP_END_W-1:0] ? w2_info.ip_end : HDR_BYTES[IP_END_W-1:0];
  assign final_nh = walk.next_header;

  assign shifted = HDR_W'(x_buf) >> {l4_start, 3'b000};
  assign frag_pos = w2_info.l3_start + IPV6_HDR_BYTES[POS_W-1:0] + {1'b0, walk.frag_unit, 3'b000};
  assign frag_unit = 64'(HDR_W'(x_buf) >> {frag_pos, 3'b000});

  // routing header address that replaces the destination in the pseudo-header, key and policy
  assign route_pos = w2_info.l3_start + IPV6_HDR_BYTES[POS_W-1:0] + {1'b0, walk.route_addr_unit, 3'b000};
  assign route_bytes = 128'(HDR_W'(x_buf) >> {route_pos, 3'b000});
  assign use_route_dst = is_v6 && walk.route_pending && walk.route_final;

  always_comb begin
    for (int i = 0; i < TCP_BYTES; i++) begin
      tcp[i] = shifted[8*i+:8];
    end
  end

  assign data_offset = tcp[12][7:4];
  assign tcp_bad = data_offset < 4'd5
      || IP_END_W'(l4_start) + IP_END_W'({data_offset, 2'b00}) > bound;
  assign tcp_len = 16'(w2_info.ip_end - IP_END_W'(l4_start));

  always_comb begin
    chain_reason = REASON_NONE;
    if (is_v6) begin
      if (w2_info.jumbo) begin
        chain_reason = REASON_UNSUPPORTED;
      end else if (walk.malformed || (walk.walked && IP_END_W'(ext_end) > bound)) begin
        chain_reason = REASON_MALFORMED;
      end else if (walk.done && walk.frag_nonzero) begin
        chain_reason = REASON_NONE;
      end else if (!walk.done && is_ext(final_nh, walk.hbh_allowed)) begin
        chain_reason = REASON_UNSUPPORTED;
      end else if (final_nh == PROTO_TCP) begin
        chain_reason = REASON_NONE;
      end else begin
        case (final_nh)
          8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254:
          chain_reason = REASON_UNSUPPORTED;
          default: chain_reason = REASON_NON_TCP;
        endcase
      end
    end
  end

  assign proto_tcp = is_v4 ? w2_info.proto == PROTO_TCP : final_nh == PROTO_TCP;
  assign is_fragment = is_v4 ? w2_info.v4_fragment
      : walk.frag_seen && (walk.frag_nonzero || walk.frag_more);
  assign first_fragment = is_fragment && (is_v4 ? w2_info.v4_first : !walk.frag_nonzero);

  always_ff @(posedge clk) begin
    out_ctx.l3 <= w2_info.l3;
    out_ctx.l3_start <= w2_info.l3_start;
    out_ctx.ip_bad <= w2_info.ip_bad;
    out_ctx.ip_end <= w2_info.ip_end;
    out_ctx.chain_reason <= chain_reason;
    out_ctx.proto_tcp <= proto_tcp;
    out_ctx.is_fragment <= is_fragment;
    out_ctx.first_fragment <= first_fragment;
    if (is_v4) begin
      out_ctx.ident <= {16'b0, w2_info.v4_ident};
      out_ctx.frag_offset <= w2_info.v4_offset;
      out_ctx.more <= w2_info.v4_more;
    end else begin
      out_ctx.ident <= {frag_unit[8*4+:8], frag_unit[8*5+:8], frag_unit[8*6+:8], frag_unit[8*7+:8]};
      out_ctx.frag_offset <= {frag_unit[8*2+:8], frag_unit[8*3+3+:5]};
      out_ctx.more <= frag_unit[8*3];
    end
    out_ctx.l4_start <= l4_start;
    out_ctx.tcp_bad <= tcp_bad;
    out_ctx.route_unknown <= is_v6 && walk.route_pending && !walk.route_final;
    out_ctx.data_offset <= data_offset;
    out_ctx.src_port <= be16(tcp[0], tcp[1]);
    out_ctx.dst_port <= be16(tcp[2], tcp[3]);
    out_ctx.seq <= {tcp[4], tcp[5], tcp[6], tcp[7]};
    out_ctx.ack <= {tcp[8], tcp[9], tcp[10], tcp[11]};
    out_ctx.flags <= tcp[13];
    out_ctx.window <= be16(tcp[14], tcp[15]);

    out_buf <= x_buf;
    for (int j = 0; j < HDR_BYTES; j++) begin
      out_l4_en[j] <= POS_W'(unsigned'(j)) >= l4_start && IP_END_W'(unsigned'(j)) < w2_info.ip_end;
    end
    for (int j = 0; j < IP_HDR_BYTES; j++) begin
      out_ip_en[j] <= is_v4 && POS_W'(unsigned'(j)) >= w2_info.l3_start && POS_W'(unsigned'(j)) < l4_start;
    end

    out_pseudo <= '0;
    if (is_v6) begin
      for (int i = 0; i < 16; i++) begin
        out_pseudo[i] <= w2_info.src[8*(15-i)+:8];
        out_pseudo[16+i] <= use_route_dst ? route_bytes[8*i+:8] : w2_info.dst[8*(15-i)+:8];
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        out_pseudo[i]   <= w2_info.src[8*(3-i)+:8];
        out_pseudo[4+i] <= w2_info.dst[8*(3-i)+:8];
      end
    end
    out_pseudo[34] <= tcp_len[15:8];
    out_pseudo[35] <= tcp_len[7:0];
    out_pseudo[37] <= PROTO_TCP;

    for (int i = 0; i < OPT_BYTES; i++) begin
      out_opt[i] <= tcp[TCP_MIN_BYTES+i];
    end
    out_opt_len  <= data_offset < 4'd5 ? '0 : {data_offset, 2'b00} - TCP_MIN_BYTES[OPT_POS_W-1:0];
    out_is_ipv6  <= is_v6;
    out_src_addr <= w2_info.src;
    out_dst_addr <= w2_info.dst;
    if (use_route_dst) begin
      for (int i = 0; i < 16; i++) begin
        out_dst_addr[8*(15-i)+:8] <= route_bytes[8*i+:8];
      end
    end
  end

  // stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      w1_valid  <= 1'b0;
      w2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      w1_valid  <= s2_valid;
      w2_valid  <= w1_valid;
      out_valid <= w2_valid;
    end
  end

endmodule
