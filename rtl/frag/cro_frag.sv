module cro_frag
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           cro_cfg_if.unit                       cfg,
    input  time_t                                now,
           cro_desc_if.frag                      frag        [PORTS],
           cro_pay_if.sink                       frag_pay    [PORTS],
           cro_buf_if.client                     frag_buf,
           cro_free_if.source                    frag_free,
           cro_mem_rd_if.client                  rd,
           cro_mem_wr_if.client                  wr,
           cro_req_if.source                     req,
    output desc_t                                req_desc,
           cro_free_if.pool                      chain_return,
           cro_event_if.source                   event_out,
           cro_stat_if.source                    stat,
    output logic                [DESC_INDEX_W:0] frag_used
);

  if ($bits(frag_desc_t) != DESC_BYTES * 8) begin : g_desc_size
    $error("fragment descriptor is %0d bits", $bits(frag_desc_t));
  end

  localparam logic [5:0] BLOCKS_END = 6'(unsigned'(FRAG_BLOCKS));
  localparam logic [2:0] DESC_LAST_BEAT = 3'(unsigned'(DESC_BEATS - 1));


  frag_state_e state;

  // port inputs
  logic [PORTS-1:0] in_valid;
  desc_t [PORTS-1:0] in_desc;
  logic [PORTS-1:0] in_pay_valid;
  data_t [PORTS-1:0] in_pay_data;
  logic [PORTS-1:0] in_pay_last;
  pay_meta_t [PORTS-1:0] in_pay_meta;
  logic take_desc;
  logic chosen;
  logic port_sel;
  logic write_pay_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign in_valid[p] = frag[p].valid;
    assign in_desc[p] = frag[p].desc;
    assign in_pay_valid[p] = frag_pay[p].valid;
    assign in_pay_data[p] = frag_pay[p].data;
    assign in_pay_last[p] = frag_pay[p].last;
    assign in_pay_meta[p] = frag_pay[p].meta;
    assign frag[p].ready = take_desc && chosen == 1'(unsigned'(p));
    assign frag_pay[p].ready = write_pay_ready && port_sel == 1'(unsigned'(p));
    assign frag[p].reread_valid = 1'b0;
    assign frag[p].reread_slot = '0;
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // keep bits and the re-read side of the ports are not used
  logic unused_ports;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_ports = ^{frag_pay[0].keep, frag_pay[1].keep, frag[0].reread_ready,
      frag[1].reread_ready, frag[0].reread_rsp_valid, frag[1].reread_rsp_valid,
      frag[0].reread_rsp_desc, frag[1].reread_rsp_desc};

  // port choice, alternating when both wait
  logic [PORTS-1:0] port_ready;
  logic prefer;

  assign port_ready = in_valid & in_pay_valid;
  assign chosen = port_ready[1] && (prefer || !port_ready[0]);

  // fragment being handled
  desc_t fd;
  pay_meta_t fmeta;
  frag_key_t key;
  logic [15:0] start_bytes;
  logic [16:0] end_bytes;
  logic [UNIT_W+1:0] start_units;
  logic [UNIT_W+1:0] end_units;
  logic [UNIT_W-1:0] length_units;
  logic [7:0] l3_len;
  logic [3:0] data_offset;
  logic [5:0] first_block;
  logic [5:0] last_block;
  logic [EVENT_DETAIL_W-1:0] frag_detail;

  assign l3_len = fmeta.offset[7:0];
  assign data_offset = fmeta.offset[11:8];
  assign frag_detail = {1'b0, fd.frag.more, length_units, fd.frag.offset_units};

  // hash and tags
  logic hash_valid;
  tag_hash_t hash;
  tag_hash_t hash_held;
  logic hash_start;

  cro_frag_hash u_hash (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (hash_start),
      .in_key    (key),
      .digest_key(cfg.cfg.digest_key),
      .out_valid (hash_valid),
      .out_hash  (hash)
  );

  logic tag_cmd_valid;
  logic tag_cmd_ready;
  tag_op_e tag_cmd_op;
  logic tag_sent;
  logic tag_rsp_valid;
  logic tag_rsp_found;
  desc_index_t tag_rsp_desc;
  tag_loc_t tag_rsp_loc;
  desc_index_t dindex;
  tag_loc_t loc;
  time_t opened;

  cro_frag_tags u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (tag_cmd_valid),
      .cmd_ready (tag_cmd_ready),
      .cmd_op    (tag_cmd_op),
      .cmd_hash  (hash_held),
      .cmd_loc   (loc),
      .cmd_desc  (dindex),
      .cmd_time  (opened),
      .now       (now),
      .timeout   (cfg.cfg.frag_timeout),
      .rsp_valid (tag_rsp_valid),
      .rsp_found (tag_rsp_found),
      .rsp_desc  (tag_rsp_desc),
      .rsp_loc   (tag_rsp_loc),
      .open_count(frag_used)
  );

  always_comb begin
    tag_cmd_op = TAG_LOOKUP;
    if (state == S_INSERT) begin
      tag_cmd_op = TAG_INSERT;
    end else if (state == S_REMOVE) begin
      tag_cmd_op = TAG_REMOVE;
    end else if (state == S_SWEEP) begin
      tag_cmd_op = TAG_SWEEP;
    end
    tag_cmd_valid = !tag_sent && tag_cmd_ready
        && (state == S_LOOKUP || state == S_INSERT || state == S_REMOVE || state == S_SWEEP);
  end

  // descriptor of the datagram
  frag_desc_t d;
  logic [DESC_BEATS*DATA_W-1:0] d_bits;
  logic is_new;
  logic sweeping;
  logic sweep_turn;
  logic pay_pending;
  logic [UNITS-1:0] mask;

  assign d_bits = d;

  // descriptor cache
  frag_desc_t [DESC_CACHE-1:0] cached;
  desc_index_t [DESC_CACHE-1:0] cached_index;
  logic [DESC_CACHE-1:0] cached_valid;
  logic [DESC_CACHE_W-1:0] cache_slot;
  logic [DESC_CACHE_W-1:0] cache_victim;
  logic cache_hit;
  logic lookup_hit;
  logic [DESC_CACHE_W-1:0] lookup_slot;
  logic [DESC_CACHE_W-1:0] store_slot;
  logic store_now;

  always_comb begin
    lookup_hit  = 1'b0;
    lookup_slot = '0;
    store_slot  = cache_victim;
    for (int e = DESC_CACHE - 1; e >= 0; e--) begin
      if (cached_valid[e] && cached_index[e] == dindex) begin
        lookup_hit  = 1'b1;
        lookup_slot = DESC_CACHE_W'(unsigned'(e));
      end
      if (!cached_valid[e]) begin
        store_slot = DESC_CACHE_W'(unsigned'(e));
      end
    end
    if (cache_hit) begin
      store_slot = cache_slot;
    end
  end

  // checks and completion
  logic malformed;
  logic tiny;
  logic oversize;
  logic overlap;
  logic bad_end;
  logic [5:0] need_blocks;
  logic [UNIT_W-1:0] units_after;
  frame_len_t total_after;
  logic end_after;
  logic complete;
  logic [5:0] block_count;
  logic [1:0] leaf_count;
  frame_len_t stream_bytes;
  logic [15:0] check_sum;

  cro_frag_check u_check (
      .clk         (clk),
      .payload_len (fd.payload_len),
      .more        (fd.frag.more),
      .offset_units(fd.frag.offset_units),
      .data_offset (data_offset),
      .addresses   ({key.src, key.dst}),
      .end_known   (d.head.end_known),
      .total       (d.head.total),
      .max_end     (d.head.max_end),
      .unit_count  (d.head.unit_count),
      .hdr_len     (d.head.hdr_len),
      .l4_sum      (d.head.l4_sum),
      .coverage    (d.coverage),
      .mask        (mask),
      .blocks      (d.blocks),
      .start_bytes (start_bytes),
      .end_bytes   (end_bytes),
      .start_units (start_units),
      .end_units   (end_units),
      .length_units(length_units),
      .first_block (first_block),
      .last_block  (last_block),
      .malformed   (malformed),
      .tiny        (tiny),
      .oversize    (oversize),
      .overlap     (overlap),
      .bad_end     (bad_end),
      .need_blocks (need_blocks),
      .units_after (units_after),
      .total_after (total_after),
      .end_after   (end_after),
      .complete    (complete),
      .block_count (block_count),
      .leaf_count  (leaf_count),
      .stream_bytes(stream_bytes),
      .check_sum   (check_sum)
  );

  // payload placement
  logic write_start;
  logic write_done;
  logic write_valid;
  mem_addr_t write_addr;
  data_t write_data;
  keep_t write_strb;
  logic write_ready;

  cro_frag_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (write_start),
      .discard        (state == S_SKIP),
      .first_byte     (start_bytes),
      .end_byte       (end_bytes),
      .header_bytes   (l3_len),
      .blocks         (d.blocks),
      .base_block_pool(cfg.cfg.base_block_pool),
      .pay_valid      (in_pay_valid[port_sel]),
      .pay_ready      (write_pay_ready),
      .pay_data       (in_pay_data[port_sel]),
      .pay_last       (in_pay_last[port_sel]),
      .wr_valid       (write_valid),
      .wr_ready       (write_ready),
      .wr_addr        (write_addr),
      .wr_data        (write_data),
      .wr_strb        (write_strb),
      .done           (write_done)
  );

  // leaf nodes
  node_ptr_t [1:0] nodes;
  logic [2:0] beat;
  logic [1:0] issued;
  logic [1:0][2:0] returned;
  logic [5:0] k;

  data_t leaf_beat;

  // a full cache writes its victim back before it takes the descriptor
  assign store_now = (state == S_STORE && (cache_hit || !cached_valid[store_slot]))
      || (state == S_EVICT && wr.req_ready && beat == DESC_LAST_BEAT);

  cro_frag_leaf u_leaf (
      .blocks     (d.blocks),
      .total      (d.head.total),
      .hdr_len    (d.head.hdr_len),
      .block_count(block_count),
      .beat       (beat),
      .next       (nodes[1]),
      .leaf_beat  (leaf_beat)
  );

  // a returned chain: each leaf is read into the descriptor register, which is free while
  // idle, and its blocks and the leaf itself are freed
  node_ptr_t chain_leaf;
  leaf_header_t chain_header;
  leaf_entry_t chain_entry;

  assign chain_header = d_bits[NODE_WORD_W-1:0];
  assign chain_entry = d_bits[{k, 6'b0}+:NODE_WORD_W];
  assign chain_return.ready = state == S_IDLE && !sweeping;

  // dram, pool and lookup requests
  cro_frag_requests u_requests (
      .rst_n          (rst_n),
      .state          (state),
      .base_frag      (cfg.cfg.base_frag),
      .base_link_table(cfg.cfg.base_link_table),
      .datagram       (d),
      .dindex         (dindex),
      .evict_desc     (cached[cache_slot]),
      .evict_index    (cached_index[cache_slot]),
      .second_half    (issued[0]),
      .beat           (beat),
      .k              (k),
      .last_block     (last_block),
      .need_blocks    (need_blocks),
      .leaf_count     (leaf_count),
      .block_count    (block_count),
      .stream_bytes   (stream_bytes),
      .nodes          (nodes),
      .leaf_beat      (leaf_beat),
      .chain_leaf     (chain_leaf),
      .chain_count    (chain_header.count),
      .chain_block    (chain_entry.block),
      .port_sel       (port_sel),
      .ident          (fd.frag.ident),
      .payload_len    (fd.payload_len),
      .write_valid    (write_valid),
      .write_ready    (write_ready),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .write_strb     (write_strb),
      .rd             (rd),
      .wr             (wr),
      .frag_buf       (frag_buf),
      .frag_free      (frag_free),
      .req            (req),
      .req_desc       (req_desc)
  );

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // reservations never ask for arrays, and the pool's pressure is not used here
  logic unused_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_buf = ^{frag_buf.array_ptr, frag_buf.pressure, wr.rsp_valid, wr.rsp_tag};

  // control
  // the sweep takes one table position after every fragment, so a steady stream of fragments
  // cannot hold the timeout off
  assign take_desc = state == S_IDLE && !sweeping && !sweep_turn && !chain_return.valid
      && |port_ready && tag_cmd_ready;

  // events and counters
  logic  overdue;
  time_t age;

  assign age = now - d.head.opened;
  assign overdue = cfg.cfg.frag_timeout != '0 && age > cfg.cfg.frag_timeout;

  cro_frag_report u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .state         (state),
      .take_desc     (take_desc),
      .sweeping      (sweeping),
      .key_differs   (d.head.key != key),
      .overdue       (overdue),
      .malformed     (malformed),
      .tiny          (tiny),
      .oversize      (oversize),
      .overlap       (overlap),
      .bad_end       (bad_end),
      .tag_rsp_valid (tag_rsp_valid),
      .tag_rsp_found (tag_rsp_found),
      .grant_valid   (frag_buf.grant_valid),
      .grant_ok      (frag_buf.grant == RESERVE_OK),
      .sum_ok        (check_sum == 16'hFFFF),
      .offered       (req.ready),
      .ident         (fd.frag.ident),
      .datagram_ident(d.head.key.ident),
      .frag_detail   (frag_detail),
      .event_out     (event_out),
      .stat          (stat)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      prefer <= 1'b0;
      port_sel <= 1'b0;
      tag_sent <= 1'b0;
      sweeping <= 1'b0;
      sweep_turn <= 1'b0;
      pay_pending <= 1'b0;
      write_start <= 1'b0;
      hash_start <= 1'b0;
      issued <= '0;
      returned <= '0;
      cached_valid <= '0;
      cache_victim <= '0;
      cache_hit <= 1'b0;
    end else begin
      write_start <= 1'b0;
      hash_start  <= take_desc;
      if (tag_cmd_valid) begin
        tag_sent <= 1'b1;
      end
      if (tag_rsp_valid) begin
        tag_sent <= 1'b0;
      end
      if (write_done) begin
        pay_pending <= 1'b0;
      end

      case (state)
        S_IDLE: begin
          if (chain_return.valid && !sweeping) begin
            chain_leaf <= node_ptr_t'(chain_return.ptr);
            state <= S_CHAIN_READ;
          end else if (take_desc) begin
            port_sel <= chosen;
            prefer <= !chosen;
            pay_pending <= 1'b1;
            sweep_turn <= 1'b1;
            state <= S_HASH;
          end else if (tag_cmd_ready && !sweeping) begin
            sweep_turn <= 1'b0;
            state <= S_SWEEP;
          end
        end
        S_HASH: begin
          if (hash_valid) begin
            state <= S_LOOKUP;
          end
        end
        S_LOOKUP: begin
          if (tag_rsp_valid) begin
            is_new <= !tag_rsp_found;
            cache_hit <= 1'b0;
            state <= tag_rsp_found ? S_FETCH : S_MASK;
          end
        end
        S_SWEEP: begin
          if (tag_rsp_valid) begin
            sweeping <= tag_rsp_found;
            cache_hit <= 1'b0;
            state <= tag_rsp_found ? S_FETCH : S_IDLE;
          end
        end
        S_FETCH: begin
          k <= '0;
          if (lookup_hit) begin
            cache_hit <= 1'b1;
            cache_slot <= lookup_slot;
            state <= S_VERIFY;
          end else begin
            state <= S_READ;
          end
        end
        S_READ: begin
          if (rd.req_ready) begin
            issued <= issued + 2'd1;
            if (issued[0]) begin
              state <= S_READ_WAIT;
            end
          end
        end
        S_READ_WAIT: begin
          if (returned[0] == 3'd4 && returned[1] == 3'd4) begin
            issued <= '0;
            returned <= '0;
            k <= '0;
            state <= S_VERIFY;
          end
        end
        S_VERIFY: begin
          if (sweeping) begin
            sweeping <= overdue;
            state <= overdue ? S_RELEASE : S_IDLE;
          end else begin
            state <= d.head.key != key ? S_SKIP : S_MASK;
            write_start <= d.head.key != key;
          end
        end
        S_MASK:  state <= S_JUDGE;
        S_JUDGE: begin
          if (malformed || tiny || overlap || bad_end || (oversize && is_new)) begin
            write_start <= 1'b1;
            state <= S_SKIP;
          end else if (oversize) begin
            k <= '0;
            state <= S_RELEASE;
          end else if (is_new) begin
            state <= S_INSERT;
          end else if (need_blocks != '0) begin
            state <= S_RESERVE;
          end else begin
            write_start <= 1'b1;
            state <= S_WRITE;
          end
        end
        S_INSERT: begin
          if (tag_rsp_valid) begin
            state <= tag_rsp_found ? S_RESERVE : S_SKIP;
            write_start <= !tag_rsp_found;
          end
        end
        S_RESERVE: begin
          if (frag_buf.reserve_ready) begin
            state <= S_GRANT;
          end
        end
        S_GRANT: begin
          if (frag_buf.grant_valid) begin
            k <= first_block;
            if (frag_buf.grant == RESERVE_OK) begin
              state <= S_POP;
            end else if (is_new) begin
              state <= S_REMOVE;
            end else begin
              write_start <= 1'b1;
              state <= S_SKIP;
            end
          end
        end
        S_POP: begin
          k <= k + 6'd1;
          if (k > last_block) begin
            write_start <= 1'b1;
            state <= S_WRITE;
          end
        end
        S_WRITE: begin
          if (write_done) begin
            state <= S_UPDATE;
          end
        end
        S_UPDATE: begin
          beat  <= '0;
          state <= complete ? S_SUM : S_STORE;
        end
        S_STORE: begin
          cache_slot <= store_slot;
          state <= store_now ? S_IDLE : S_EVICT;
        end
        S_EVICT: begin
          if (wr.req_ready) begin
            beat <= beat + 3'd1;
            if (beat == DESC_LAST_BEAT) begin
              state <= S_IDLE;
            end
          end
        end
        S_SUM: begin
          k <= '0;
          if (check_sum != 16'hFFFF) begin
            state <= S_RELEASE;
          end else if (stream_bytes != '0) begin
            state <= S_NODE_RESERVE;
          end else begin
            state <= S_OFFER;
          end
        end
        S_NODE_RESERVE: begin
          if (frag_buf.reserve_ready) begin
            state <= S_NODE_GRANT;
          end
        end
        S_NODE_GRANT: begin
          if (frag_buf.grant_valid) begin
            beat  <= '0;
            state <= frag_buf.grant == RESERVE_OK ? S_NODE_POP : S_RELEASE;
          end
        end
        S_NODE_POP: begin
          nodes[beat[0]] <= frag_buf.node_ptr;
          beat <= beat + 3'd1;
          if (2'(beat + 3'd1) == leaf_count) begin
            beat  <= '0;
            state <= S_LEAF_WRITE;
          end
        end
        S_LEAF_WRITE: begin
          if (wr.req_ready) begin
            beat <= beat + 3'd1;
            if (beat == {leaf_count == 2'd2, 2'b11}) begin
              state <= S_OFFER;
            end
          end
        end
        S_OFFER: begin
          if (req.ready) begin
            k <= '0;
            state <= stream_bytes == '0 ? S_RELEASE : S_REMOVE;
          end
        end
        S_CHAIN_READ: begin
          if (rd.req_ready) begin
            state <= S_CHAIN_WAIT;
          end
        end
        S_CHAIN_WAIT: begin
          if (returned[0] == 3'd4) begin
            returned <= '0;
            k <= 6'd1;
            state <= S_CHAIN_FREE;
          end
        end
        S_CHAIN_FREE: begin
          if (k > 6'(chain_header.count)) begin
            state <= S_CHAIN_NODE;
          end else if (frag_free.ready) begin
            k <= k + 6'd1;
          end
        end
        S_CHAIN_NODE: begin
          if (frag_free.ready) begin
            chain_leaf <= chain_header.next;
            state <= chain_header.next_valid ? S_CHAIN_READ : S_IDLE;
          end
        end
        S_RELEASE: begin
          if (k >= BLOCKS_END) begin
            state <= S_REMOVE;
          end else if (!d.blocks[k].valid || frag_free.ready) begin
            k <= k + 6'd1;
          end
        end
        S_REMOVE: begin
          if (cache_hit) begin
            cached_valid[cache_slot] <= 1'b0;
          end
          if (tag_rsp_valid) begin
            sweeping <= 1'b0;
            if (pay_pending) begin
              write_start <= 1'b1;
              state <= S_SKIP;
            end else begin
              state <= S_IDLE;
            end
          end
        end
        S_SKIP: begin
          if (write_done) begin
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase

      if (store_now) begin
        cached_valid[store_slot] <= 1'b1;
        if (!cache_hit) begin
          cache_victim <= cache_victim + 1'b1;
        end
      end

      if (rd.rsp_valid) begin
        returned[rd.rsp_tag[0]] <= returned[rd.rsp_tag[0]] + 3'd1;
      end
    end
  end

  // datagram state, the two halves of a read coming back under tags 0 and 1
  always_ff @(posedge clk) begin
    logic [DESC_BEATS*DATA_W-1:0] d_bits_next;
    if (take_desc) begin
      fd <= in_desc[chosen];
      fmeta <= in_pay_meta[chosen];
      key <= key_of(in_desc[chosen].key.is_ipv6, in_desc[chosen].frag.ident, in_pay_data[chosen]);
    end
    if (hash_valid) begin
      hash_held <= hash;
    end
    if (state == S_LOOKUP && tag_rsp_valid) begin
      dindex <= tag_rsp_desc;
      loc <= tag_rsp_loc;
      if (!tag_rsp_found) begin
        d <= '0;
        d.head.key <= key;
      end
    end
    if ((state == S_SWEEP || state == S_INSERT) && tag_rsp_valid) begin
      dindex <= tag_rsp_desc;
      loc <= tag_rsp_loc;
    end
    if (state == S_FETCH && lookup_hit) begin
      d <= cached[lookup_slot];
    end
    if (rd.rsp_valid) begin
      d_bits_next = d;
      d_bits_next[{rd.rsp_tag[0], returned[rd.rsp_tag[0]][1:0], 9'b0}+:DATA_W] = rd.rsp_data;
      d <= d_bits_next;
    end
    if (state == S_JUDGE) begin
      opened <= now;
    end
    if (state == S_MASK) begin
      for (int u = 0; u < UNITS; u++) begin
        mask[u] <= (UNIT_W + 2)'(unsigned'(u)) >= start_units
            && (UNIT_W + 2)'(unsigned'(u)) < end_units;
      end
    end
    if (state == S_POP && k <= last_block && !d.blocks[k].valid) begin
      d.blocks[k].valid <= 1'b1;
      d.blocks[k].ptr   <= frag_buf.block_ptr;
      d.blocks[k].spare <= '0;
    end
    if (state == S_RELEASE && k < BLOCKS_END && frag_free.ready) begin
      d.blocks[k].valid <= 1'b0;
    end
    if (state == S_UPDATE) begin
      d.coverage <= d.coverage | mask;
      d.head.l4_sum <= add16(d.head.l4_sum, fd.frag.l4_sum);
      d.head.unit_count <= units_after;
      d.head.total <= total_after;
      d.head.end_known <= end_after;
      if (is_new) begin
        d.head.opened <= opened;
      end
      if (end_bytes > 17'(d.head.max_end)) begin
        d.head.max_end <= frame_len_t'(end_bytes);
      end
      if (start_units == '0) begin
        d.head.first_seen <= 1'b1;
        d.head.hdr_len <= {2'b0, data_offset, 2'b00};
        d.head.flow_key <= fd.key;
        d.head.dir <= fd.dir;
        d.head.policy <= fd.policy;
        d.head.seq <= fd.seq;
        d.head.ack <= fd.ack;
        d.head.flags <= fd.flags;
        d.head.window <= fd.window;
        d.head.wscale_present <= fd.wscale_present;
        d.head.wscale <= fd.wscale;
        d.head.ts_present <= fd.ts_present;
        d.head.ts_value <= fd.ts_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_now) begin
      cached[store_slot] <= d;
      cached_index[store_slot] <= dindex;
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_state = ^{rd.rsp_last, fd.port, fd.slot, fd.payload_start, fmeta.flow_id,
      fmeta.dir, fmeta.offset[31:12], fmeta.length, fmeta.plan, fmeta.gap, fmeta.end_of_stream,
      fmeta.abort, chain_header.spare, chain_entry.spare, chain_entry.span_offset,
      chain_entry.bytes, chain_entry.first};

endmodule
