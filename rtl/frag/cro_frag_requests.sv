module cro_frag_requests
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                       rst_n,
    input  frag_state_e                state,
    input  mem_addr_t                  base_frag,
    input  mem_addr_t                  base_link_table,
    input  frag_desc_t                 datagram,
    input  desc_index_t                dindex,
    input  frag_desc_t                 evict_desc,
    input  desc_index_t                evict_index,
    input  logic                       second_half,
    input  logic                [ 2:0] beat,
    input  logic                [ 5:0] k,
    input  logic                [ 5:0] last_block,
    input  logic                [ 5:0] need_blocks,
    input  logic                [ 1:0] leaf_count,
    input  logic                [ 5:0] block_count,
    input  frame_len_t                 stream_bytes,
    input  node_ptr_t           [ 1:0] nodes,
    input  data_t                      leaf_beat,
    input  node_ptr_t                  chain_leaf,
    input  leaf_entry_index_t          chain_count,
    input  block_ptr_t                 chain_block,
    input  logic                       port_sel,
    input  logic                [31:0] ident,
    input  frame_len_t                 payload_len,
    input  logic                       write_valid,
    output logic                       write_ready,
    input  mem_addr_t                  write_addr,
    input  data_t                      write_data,
    input  keep_t                      write_strb,
           cro_mem_rd_if.client        rd,
           cro_mem_wr_if.client        wr,
           cro_buf_if.client           frag_buf,
           cro_free_if.source          frag_free,
           cro_req_if.source           req,
    output desc_t                      req_desc
);

  localparam logic [5:0] BLOCKS_END = 6'(unsigned'(FRAG_BLOCKS));

  logic [DESC_BEATS*DATA_W-1:0] evict_bits;

  assign evict_bits = evict_desc;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_datagram;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_datagram = ^{datagram.block_spare, datagram.coverage_spare, datagram.coverage};

  // dram requests
  always_comb begin
    rd.req_valid = state == S_READ || state == S_CHAIN_READ;
    rd.req_addr  = base_frag + {19'b0, dindex, 9'b0} + {31'b0, second_half, 8'b0};
    rd.req_beats = 2'd3;
    rd.req_tag   = mem_tag_t'(second_half);
    if (state == S_CHAIN_READ) begin
      rd.req_addr = base_link_table + {11'b0, chain_leaf, 8'b0};
      rd.req_tag  = '0;
    end

    wr.req_ack   = 1'b0;
    wr.req_tag   = '0;
    wr.req_valid = 1'b0;
    wr.req_addr  = write_addr;
    wr.req_data  = write_data;
    wr.req_strb  = write_strb;
    write_ready  = 1'b0;
    if (state == S_WRITE) begin
      wr.req_valid = write_valid;
      write_ready  = wr.req_ready;
    end else if (state == S_EVICT) begin
      wr.req_valid = 1'b1;
      wr.req_addr  = base_frag + {19'b0, evict_index, 9'b0} + {31'b0, beat, 6'b0};
      wr.req_data  = evict_bits[{beat, 9'b0}+:DATA_W];
      wr.req_strb  = '1;
    end else if (state == S_LEAF_WRITE) begin
      wr.req_valid = 1'b1;
      wr.req_addr  = base_link_table + {11'b0, nodes[beat[2]], 8'b0} + {32'b0, beat[1:0], 6'b0};
      wr.req_data  = leaf_beat;
      wr.req_strb  = '1;
    end

    // nothing leaves in reset, where the state is not yet defined
    if (!rst_n) begin
      rd.req_valid = 1'b0;
      wr.req_valid = 1'b0;
    end
  end

  // pool requests
  always_comb begin
    frag_buf.reserve_valid = state == S_RESERVE || state == S_NODE_RESERVE;
    frag_buf.reserve_blocks = state == S_RESERVE ? need_blocks : '0;
    frag_buf.reserve_nodes = state == S_NODE_RESERVE ? RESERVE_NODES_W'(leaf_count) : '0;
    frag_buf.reserve_array = 1'b0;
    frag_buf.reserve_quota = 1'b0;
    frag_buf.reserve_dir_blocks = '0;
    frag_buf.reserve_flow_id = '0;
    frag_buf.reserve_dir = 1'b0;
    frag_buf.reserve_seq = ident;
    frag_buf.reserve_length = payload_len;
    frag_buf.block_pop = state == S_POP && k <= last_block && !datagram.blocks[k].valid;
    frag_buf.node_pop = state == S_NODE_POP;
    frag_buf.array_pop = 1'b0;

    frag_free.valid = state == S_RELEASE && k < BLOCKS_END && datagram.blocks[k].valid;
    frag_free.kind = FREE_BLOCK;
    frag_free.ptr = datagram.blocks[k].ptr;
    if (state == S_CHAIN_FREE) begin
      frag_free.valid = k <= 6'(chain_count);
      frag_free.ptr   = chain_block;
    end else if (state == S_CHAIN_NODE) begin
      frag_free.valid = 1'b1;
      frag_free.kind  = FREE_NODE;
      frag_free.ptr   = block_ptr_t'(chain_leaf);
    end

    if (!rst_n) begin
      frag_buf.reserve_valid = 1'b0;
      frag_buf.block_pop = 1'b0;
      frag_buf.node_pop = 1'b0;
      frag_free.valid = 1'b0;
    end
  end

  // reassembled datagram
  always_comb begin
    frag_detail_t detail;
    detail = '0;
    detail.blocks = block_count;
    detail.chain_valid = stream_bytes != '0;
    detail.leaf = nodes[0];

    req.valid = rst_n && state == S_OFFER;
    req.req = '0;
    req.req.source = SOURCE_FRAG;
    req.req.key = datagram.head.flow_key;
    req.req.dir = datagram.head.dir;
    req.req.seq = datagram.head.seq;
    req.req.detail = detail;

    req_desc = '0;
    req_desc.port = port_sel;
    req_desc.key = datagram.head.flow_key;
    req_desc.dir = datagram.head.dir;
    req_desc.seq = datagram.head.seq;
    req_desc.ack = datagram.head.ack;
    req_desc.flags = datagram.head.flags;
    req_desc.window = datagram.head.window;
    req_desc.wscale_present = datagram.head.wscale_present;
    req_desc.wscale = datagram.head.wscale;
    req_desc.ts_present = datagram.head.ts_present;
    req_desc.ts_value = datagram.head.ts_value;
    req_desc.payload_len = stream_bytes;
    req_desc.policy = datagram.head.policy;
    req_desc.frag.is_fragment = 1'b1;
    req_desc.frag.ident = datagram.head.key.ident;
    req_desc.frag.l4_sum = datagram.head.l4_sum;
  end

endmodule
