module cro_parse_build
  import cro_pkg::*;
  import cro_parse_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       res_valid,
    input  parse_res_t res_data,
    input  logic       fe_valid,
    output logic       fe_ready,
    input  frame_end_t fe_data,
    output logic       commit_valid,
    output commit_t    commit
);

  localparam int RES_DEPTH = 4;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // one result waits at most, the checker asserts the room
  logic res_in_ready;
  logic [$clog2(RES_DEPTH + 1)-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  logic head_valid;
  parse_res_t head;
  logic pair;

  // header results wait here for their frame ends
  cro_fifo #(
      .WIDTH(PARSE_RES_W),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_valid),
      .in_ready (res_in_ready),
      .in_data  (res_data),
      .out_valid(head_valid),
      .out_ready(pair),
      .out_data (head),
      .count    (res_count)
  );

  assign pair = head_valid && fe_valid;
  assign fe_ready = pair;

  // stage c1: sums and checks
  logic c1_valid;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the length fields were consumed by stage c1
  hdr_ctx_t c1_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  opt_res_t c1_opt;
  flow_key_t c1_key;
  logic c1_dir;
  policy_e c1_policy;
  port_slot_t c1_slot;
  ring_ptr_t c1_ring_start;
  frame_len_t c1_frame_len;
  logic c1_mac_error;
  logic c1_oversize;
  logic [15:0] c1_l4_sum;
  logic c1_tcp_sum_ok;
  logic c1_ip_sum_ok;
  logic c1_short;
  logic c1_ip_len_bad;
  logic c1_fields;
  logic [13:0] c1_l4_bytes;
  logic [9:0] c1_tcp_hdr_bytes;

  always_ff @(posedge clk) begin
    logic [15:0] l4_sum;
    l4_sum = add16(head.l4_sum, fe_data.tail_sum);
    c1_ctx <= head.ctx;
    c1_opt <= head.opt;
    c1_key <= head.key;
    c1_dir <= head.dir;
    c1_policy <= head.policy;
    c1_slot <= fe_data.slot;
    c1_ring_start <= fe_data.ring_start;
    c1_frame_len <= fe_data.frame_len;
    c1_mac_error <= fe_data.mac_error;
    c1_oversize <= fe_data.oversize;
    c1_l4_sum <= l4_sum;
    c1_tcp_sum_ok <= add16(l4_sum, head.pseudo_sum) == 16'hFFFF;
    c1_ip_sum_ok <= head.ip_sum == 16'hFFFF;
    c1_short <= IP_END_W'(fe_data.frame_len) < IP_END_W'(head.ctx.l3_start);
    c1_ip_len_bad <= head.ctx.ip_bad || head.ctx.ip_end > IP_END_W'(fe_data.frame_len);
    c1_fields <= !head.ctx.is_fragment || (head.ctx.first_fragment && !head.ctx.tcp_bad);
    c1_l4_bytes <= 14'(head.ctx.ip_end - IP_END_W'(head.ctx.l4_start));
    c1_tcp_hdr_bytes <= 10'({head.ctx.data_offset, 2'b00});
  end

  // stage c2: reason and descriptor
  reason_e reason;
  logic drop;

  always_comb begin
    drop   = 1'b0;
    reason = REASON_NONE;
    if (c1_oversize) begin
      drop   = 1'b1;
      reason = REASON_OVERSIZE;
    end else if (c1_mac_error) begin
      reason = REASON_MAC_ERROR;
    end else if (c1_short) begin
      reason = REASON_MALFORMED;
    end else if (c1_ctx.l3 == L3_OTHER) begin
      reason = REASON_NON_TCP;
    end else if (c1_ip_len_bad) begin
      reason = REASON_MALFORMED;
    end else if (c1_ctx.l3 == L3_IPV4 && !c1_ip_sum_ok) begin
      reason = REASON_IP_CHECKSUM;
    end else if (c1_ctx.chain_reason != REASON_NONE) begin
      reason = c1_ctx.chain_reason;
    end else if (c1_ctx.is_fragment) begin
      reason = c1_ctx.proto_tcp ? REASON_FRAGMENT : REASON_NON_TCP;
    end else if (!c1_ctx.proto_tcp) begin
      reason = REASON_NON_TCP;
    end else if (c1_ctx.tcp_bad || c1_opt.bad) begin
      reason = REASON_MALFORMED;
    end else if (c1_ctx.route_unknown) begin
      reason = REASON_SEGMENTS_LEFT;
    end else if (!c1_tcp_sum_ok) begin
      reason = REASON_TCP_CHECKSUM;
    end
  end

  always_ff @(posedge clk) begin
    logic options;
    options = c1_fields && !c1_opt.bad;

    if (drop) begin
      commit.kind <= SLOT_DROP;
    end else if (reason == REASON_NONE) begin
      commit.kind <= SLOT_PIPE;
    end else if (reason == REASON_FRAGMENT) begin
      commit.kind <= SLOT_FRAG;
    end else begin
      commit.kind <= SLOT_BYPASS;
    end

    commit.desc.port <= 1'(PORT);
    commit.desc.slot <= slot_t'(c1_slot);
    commit.desc.key <= c1_key;
    commit.desc.dir <= c1_dir;
    commit.desc.seq <= c1_fields ? c1_ctx.seq : '0;
    commit.desc.ack <= c1_fields ? c1_ctx.ack : '0;
    commit.desc.flags <= c1_fields ? c1_ctx.flags : '0;
    commit.desc.window <= c1_fields ? c1_ctx.window : '0;
    commit.desc.wscale_present <= options && c1_opt.wscale_present;
    commit.desc.wscale <= options ? c1_opt.wscale : '0;
    commit.desc.ts_present <= options && c1_opt.ts_present;
    commit.desc.ts_value <= options ? c1_opt.ts_value : '0;
    commit.desc.policy <= c1_policy;
    // fragment payload is read out from the ip header on, so cro_frag sees the addresses
    if (c1_ctx.is_fragment) begin
      commit.desc.payload_len <= c1_l4_bytes;
      commit.desc.payload_start <= 10'(c1_ctx.l4_start);
      commit.info.payload_start <= 10'(c1_ctx.l3_start);
      commit.desc.frag.is_fragment <= 1'b1;
      commit.desc.frag.ident <= c1_ctx.ident;
      commit.desc.frag.offset_units <= c1_ctx.frag_offset;
      commit.desc.frag.more <= c1_ctx.more;
      commit.desc.frag.l4_sum <= c1_l4_sum;
    end else begin
      commit.desc.payload_len <= c1_l4_bytes - 14'(c1_tcp_hdr_bytes);
      commit.desc.payload_start <= 10'(c1_ctx.l4_start) + c1_tcp_hdr_bytes;
      commit.info.payload_start <= 10'(c1_ctx.l4_start) + c1_tcp_hdr_bytes;
      commit.desc.frag <= '0;
    end

    commit.info.frag <= reason == REASON_FRAGMENT;
    commit.info.frag_len <= 14'(c1_ctx.ip_end - IP_END_W'(c1_ctx.l3_start));
    commit.info.frag_l3_len <= 8'(c1_ctx.l4_start - c1_ctx.l3_start);
    commit.info.frag_data_offset <= c1_fields ? c1_ctx.data_offset : '0;
    commit.info.ring_start <= c1_ring_start;
    commit.info.frame_len <= c1_frame_len;
    commit.info.reason <= reason;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      commit_valid <= 1'b0;
    end else begin
      c1_valid <= pair;
      commit_valid <= c1_valid;
    end
  end

endmodule
