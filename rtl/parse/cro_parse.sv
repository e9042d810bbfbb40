module cro_parse
  import cro_pkg::*;
  import cro_parse_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit FRAG_PAYLOAD = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
          cro_cfg_if.unit      cfg,
          cro_axis_if.sink     rx,
          cro_axis_if.source   pt,
          cro_desc_if.parse    desc,
          cro_desc_if.parse    frag,
          cro_pay_if.source    frag_pay,
          cro_verdict_if.parse verdict,
          cro_pay_if.source    cut,
          cro_pay_if.source    store,
          cro_event_if.source  event_out,
          cro_stat_if.source   stat
);

  // cfg fields the parser does not use
  // slang lint_off unused-but-set-variable
  logic unused_cfg;
  // slang lint_on unused-but-set-variable

  assign unused_cfg = ^cfg.cfg;

  // ingress
  logic [RING_PTR_W:0] ring_free_ptr;
  logic [PORT_SLOT_W:0] slot_head;
  logic [PORT_SLOT_W:0] slot_tail;
  logic ring_we;
  ring_ptr_t ring_waddr;
  data_t ring_wdata;
  logic reserve_valid;
  port_slot_t reserve_slot;
  logic end_valid;
  port_slot_t end_slot;
  logic [RING_PTR_W:0] end_ring;
  logic hdr_in_valid;
  hdr_buf_t hdr_in_buf;
  logic fe_valid;
  logic fe_ready;
  frame_end_t fe_data;
  logic stat_packet;
  logic stat_bytes_valid;
  logic [15:0] stat_bytes;
  logic stat_backpressure;

  cro_parse_rx u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (cfg.cfg.enable),
      .rx_valid         (rx.tvalid),
      .rx_ready         (rx.tready),
      .rx_data          (rx.tdata),
      .rx_keep          (rx.tkeep),
      .rx_last          (rx.tlast),
      .rx_error         (rx.tuser[0]),
      .ring_free_ptr    (ring_free_ptr),
      .slot_head        (slot_head),
      .slot_tail        (slot_tail),
      .ring_we          (ring_we),
      .ring_waddr       (ring_waddr),
      .ring_wdata       (ring_wdata),
      .reserve_valid    (reserve_valid),
      .reserve_slot     (reserve_slot),
      .end_valid        (end_valid),
      .end_slot         (end_slot),
      .end_ring         (end_ring),
      .hdr_valid        (hdr_in_valid),
      .hdr_buf          (hdr_in_buf),
      .fe_valid         (fe_valid),
      .fe_ready         (fe_ready),
      .fe_data          (fe_data),
      .stat_packet      (stat_packet),
      .stat_bytes_valid (stat_bytes_valid),
      .stat_bytes       (stat_bytes),
      .stat_backpressure(stat_backpressure)
  );

  // header parse
  logic x_valid;
  hdr_ctx_t x_ctx;
  hdr_buf_t x_buf;
  byte_en_t x_l4_en;
  logic [IP_HDR_BYTES-1:0] x_ip_en;
  logic [PSEUDO_BYTES-1:0][7:0] x_pseudo;
  opt_bytes_t x_opt;
  logic [OPT_POS_W-1:0] x_opt_len;
  logic x_is_ipv6;
  logic [127:0] x_src_addr;
  logic [127:0] x_dst_addr;

  cro_parse_hdr u_hdr (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (hdr_in_valid),
      .in_buf      (hdr_in_buf),
      .out_valid   (x_valid),
      .out_ctx     (x_ctx),
      .out_buf     (x_buf),
      .out_l4_en   (x_l4_en),
      .out_ip_en   (x_ip_en),
      .out_pseudo  (x_pseudo),
      .out_opt     (x_opt),
      .out_opt_len (x_opt_len),
      .out_is_ipv6 (x_is_ipv6),
      .out_src_addr(x_src_addr),
      .out_dst_addr(x_dst_addr)
  );

  // side units, all SIDE_LATENCY cycles behind the extract stage
  logic [15:0] l4_sum;
  logic [15:0] ip_sum;
  logic [15:0] pseudo_sum;
  logic [2:0][15:0] sums_late;
  opt_res_t opt_res;
  flow_key_t key;
  logic key_dir;
  policy_e policy;
  logic [15:0] key_src_port;
  logic [15:0] key_dst_port;
  logic ports_present;

  cro_parse_csum #(
      .BYTES(HDR_BYTES)
  ) u_l4_sum (
      .clk     (clk),
      .in_bytes(x_buf),
      .in_en   (x_l4_en),
      .out_sum (l4_sum)
  );

  cro_parse_csum #(
      .BYTES(IP_HDR_BYTES)
  ) u_ip_sum (
      .clk     (clk),
      .in_bytes(x_buf[IP_HDR_BYTES-1:0]),
      .in_en   (x_ip_en),
      .out_sum (ip_sum)
  );

  cro_parse_csum #(
      .BYTES(PSEUDO_BYTES)
  ) u_pseudo_sum (
      .clk     (clk),
      .in_bytes(x_pseudo),
      .in_en   ('1),
      .out_sum (pseudo_sum)
  );

  if (SIDE_LATENCY != CSUM_LATENCY + 1) begin : g_sum_latency
    $error("checksum trees must be one cycle shorter than the other side units");
  end

  always_ff @(posedge clk) begin
    sums_late <= {pseudo_sum, ip_sum, l4_sum};
  end

  cro_parse_tcpopt u_tcpopt (
      .clk    (clk),
      .in_opt (x_opt),
      .in_len (x_opt_len),
      .out_res(opt_res)
  );

  // a fragment without a whole tcp header keys on its addresses alone
  assign ports_present = !x_ctx.is_fragment || (x_ctx.first_fragment && !x_ctx.tcp_bad);
  assign key_src_port  = ports_present ? x_ctx.src_port : '0;
  assign key_dst_port  = ports_present ? x_ctx.dst_port : '0;

  cro_parse_key u_key (
      .clk        (clk),
      .in_is_ipv6 (x_is_ipv6),
      .in_src_addr(x_src_addr),
      .in_dst_addr(x_dst_addr),
      .in_src_port(key_src_port),
      .in_dst_port(key_dst_port),
      .digest_key (cfg.cfg.digest_key),
      .out_key    (key),
      .out_dir    (key_dir)
  );

  cro_parse_policy u_policy (
      .clk           (clk),
      .in_is_ipv6    (x_is_ipv6),
      .in_dst_addr   (x_dst_addr),
      .table_in      (cfg.cfg.policy_table),
      .default_policy(cfg.cfg.default_policy),
      .out_policy    (policy)
  );

  logic side_valid;
  hdr_ctx_t side_ctx;
  parse_res_t res;

  cro_parse_delay #(
      .WIDTH($bits(hdr_ctx_t)),
      .DEPTH(SIDE_LATENCY)
  ) u_ctx_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (x_valid),
      .in_data  (x_ctx),
      .out_valid(side_valid),
      .out_data (side_ctx)
  );

  always_comb begin
    res.ctx = side_ctx;
    res.l4_sum = sums_late[0];
    res.ip_sum = sums_late[1];
    res.pseudo_sum = sums_late[2];
    res.opt = opt_res;
    res.key = key;
    res.dir = key_dir;
    res.policy = policy;
  end

  // join with the frame end and classify
  logic commit_valid;
  commit_t commit;

  cro_parse_build #(
      .PORT(PORT)
  ) u_build (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_valid   (side_valid),
      .res_data    (res),
      .fe_valid    (fe_valid),
      .fe_ready    (fe_ready),
      .fe_data     (fe_data),
      .commit_valid(commit_valid),
      .commit      (commit)
  );

  // slot table
  logic done_valid;
  port_slot_t done_slot;

  cro_parse_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .reserve_valid   (reserve_valid),
      .reserve_slot    (reserve_slot),
      .end_valid       (end_valid),
      .end_slot        (end_slot),
      .end_ring        (end_ring),
      .slot_tail       (slot_tail),
      .slot_head       (slot_head),
      .ring_free_ptr   (ring_free_ptr),
      .commit_valid    (commit_valid),
      .commit_kind     (commit.kind),
      .commit_desc     (commit.desc),
      .done_valid      (done_valid),
      .done_slot       (done_slot),
      .reread_valid    (desc.reread_valid),
      .reread_ready    (desc.reread_ready),
      .reread_slot     (port_slot_t'(desc.reread_slot)),
      .reread_rsp_valid(desc.reread_rsp_valid),
      .reread_rsp_desc (desc.reread_rsp_desc),
      .desc_valid      (desc.valid),
      .desc_ready      (desc.ready),
      .desc_data       (desc.desc),
      .frag_valid      (frag.valid),
      .frag_ready      (frag.ready),
      .frag_data       (frag.desc)
  );

  // fragment descriptors are never re-read
  assign frag.reread_ready = 1'b0;
  assign frag.reread_rsp_valid = 1'b0;
  assign frag.reread_rsp_desc = '0;

  // packet ring
  logic ring_re;
  ring_ptr_t ring_raddr;
  data_t ring_rdata;

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RING_BEATS)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(ring_waddr),
      .wdata(ring_wdata),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(ring_rdata)
  );

  // read-out
  pt_user_t pt_user;

  cro_parse_readout #(
      .FRAG_PAYLOAD(FRAG_PAYLOAD)
  ) u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_valid (commit_valid),
      .commit       (commit),
      .verdict_valid(verdict.valid),
      .verdict_ready(verdict.ready),
      .verdict      (verdict.verdict),
      .ring_re      (ring_re),
      .ring_raddr   (ring_raddr),
      .ring_rdata   (ring_rdata),
      .done_valid   (done_valid),
      .done_slot    (done_slot),
      .pt_valid     (pt.tvalid),
      .pt_ready     (pt.tready),
      .pt_data      (pt.tdata),
      .pt_keep      (pt.tkeep),
      .pt_last      (pt.tlast),
      .pt_user      (pt_user),
      .cut_valid    (cut.valid),
      .cut_ready    (cut.ready),
      .cut_data     (cut.data),
      .cut_keep     (cut.keep),
      .cut_last     (cut.last),
      .cut_meta     (cut.meta),
      .store_valid  (store.valid),
      .store_ready  (store.ready),
      .store_data   (store.data),
      .store_keep   (store.keep),
      .store_last   (store.last),
      .store_meta   (store.meta),
      .frag_valid   (frag_pay.valid),
      .frag_ready   (frag_pay.ready),
      .frag_data    (frag_pay.data),
      .frag_keep    (frag_pay.keep),
      .frag_last    (frag_pay.last),
      .frag_meta    (frag_pay.meta)
  );

  assign pt.tuser = pt_user;

  // oversize drop event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.valid <= 1'b0;
    end else begin
      event_out.valid <= commit_valid && commit.kind == SLOT_DROP;
    end
  end

  always_ff @(posedge clk) begin
    event_out.event_data.kind <= EVENT_OVERSIZE;
    event_out.event_data.flow_id <= '0;
    event_out.event_data.dir <= 1'b0;
    event_out.event_data.seq <= '0;
    event_out.event_data.detail <= {1'(PORT), 11'b0, commit.info.frame_len};
  end

  // statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[STAT_PACKETS] <= stat_packet;
      stat.inc[STAT_BYTES] <= stat_bytes_valid;
      stat.inc[STAT_BACKPRESSURE] <= stat_backpressure;
      for (int r = 0; r < REASONS; r++) begin
        stat.inc[STAT_REASON_BASE+r] <= commit_valid && commit.kind != SLOT_PIPE
            && commit.info.reason == reason_e'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    stat.amount <= '0;
    for (int i = 0; i < STAT_COUNT; i++) begin
      stat.amount[i] <= 16'd1;
    end
    stat.amount[STAT_BYTES] <= stat_bytes;
  end

endmodule
