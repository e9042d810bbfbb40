module cro_emit_leaf
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input mem_addr_t base_link_table,

    input  logic      [DRAIN_SLOTS-1:0] slot_active,
    input  logic      [DRAIN_SLOTS-1:0] slot_wants,
    input  node_ptr_t [DRAIN_SLOTS-1:0] slot_leaf,
    input  seq_t      [DRAIN_SLOTS-1:0] slot_stop,
    output logic      [DRAIN_SLOTS-1:0] slot_leaf_ready,

    input  drain_slot_t  turn_slot,
    input  logic         turn_active,
    output logic         cur_ready,
    output leaf_index_t  cur_index,
    output seq_t         cur_limit,
    output leaf_header_t cur_header,
    output logic         next_ready,
    input  logic         advance,
    input  logic         reread,

    input  logic       ram_re,
    input  leaf_beat_t ram_raddr,
    output data_t      ram_rdata,

    output logic      req_valid,
    input  logic      req_take,
    output mem_addr_t req_addr,
    output mem_tag_t  req_tag,

    input logic     rsp_valid,
    input data_t    rsp_data,
    input mem_tag_t rsp_tag,
    input logic     rsp_last
);

  localparam int QUEUE = 3;
  localparam int QUEUE_W = 2;
  localparam int FREE_W = $clog2(LEAF_BUFFERS + 1);

  // buffers
  leaf_state_e [LEAF_BUFFERS-1:0] buf_state;
  logic [LEAF_BUFFERS-1:0] buf_orphan;
  drain_slot_t [LEAF_BUFFERS-1:0] buf_slot;
  node_ptr_t [LEAF_BUFFERS-1:0] buf_leaf;
  seq_t [LEAF_BUFFERS-1:0] buf_limit;
  logic [LEAF_BUFFERS-1:0] buf_seen;
  leaf_header_t [LEAF_BUFFERS-1:0] buf_header;

  // leaves of each slot in chain order, the slot's current leaf first
  logic [DRAIN_SLOTS-1:0][QUEUE_W-1:0] queue_count;
  leaf_index_t [DRAIN_SLOTS-1:0][QUEUE-1:0] queue;

  leaf_index_t [DRAIN_SLOTS-1:0] head;
  leaf_index_t [DRAIN_SLOTS-1:0] tail;

  always_comb begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      head[s] = queue[s][0];
      tail[s] = (queue_count[s] == '0) ? queue[s][0] : queue[s][queue_count[s]-QUEUE_W'(unsigned'(1))];
      slot_leaf_ready[s] = !slot_wants[s]
          || ((queue_count[s] != '0) && (buf_state[head[s]] == LEAF_READY));
    end
  end

  // the turn's slot
  leaf_index_t next_index;

  assign cur_index = head[turn_slot];
  assign next_index = queue[turn_slot][1];
  assign cur_ready = (queue_count[turn_slot] != '0) && (buf_state[cur_index] == LEAF_READY);
  assign next_ready = (queue_count[turn_slot] > QUEUE_W'(unsigned'(1)))
      && (buf_state[next_index] == LEAF_READY);
  assign cur_limit = buf_limit[cur_index];
  assign cur_header = buf_header[cur_index];

  // free buffers
  logic [FREE_W-1:0] free_count;
  logic free_any;
  leaf_index_t free_index;

  always_comb begin
    free_count = '0;
    free_any   = 1'b0;
    free_index = '0;
    for (int b = LEAF_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == LEAF_EMPTY) begin
        free_count = free_count + FREE_W'(unsigned'(1));
        free_any   = 1'b1;
        free_index = leaf_index_t'(b);
      end
    end
  end

  // One slot is looked at per cycle in turn, and the turn's slot every cycle. A slot's first
  // leaf needs two free buffers so that the turn can always read ahead.
  drain_slot_t scan;
  logic grow_valid;
  drain_slot_t grow_slot;
  node_ptr_t grow_leaf;

  // header just arrived
  logic chain_valid;
  leaf_index_t chain_index;
  drain_slot_t chain_slot;
  logic chain_turn;
  logic chain_ok;

  function automatic logic can_chain(input logic [QUEUE_W-1:0] count, input leaf_index_t last,
                                     input logic [LEAF_BUFFERS-1:0] seen,
                                     input leaf_header_t [LEAF_BUFFERS-1:0] header);
    return (count != '0) && (count < QUEUE_W'(unsigned'(QUEUE))) && seen[last] && header[last].next_valid;
  endfunction

  // The slot of a header that arrived last cycle chains its next leaf at once, whether or not
  // it holds the turn, because a slot waiting for that leaf has no turn to chain it from.
  assign chain_slot = buf_slot[chain_index];
  assign chain_turn = turn_active && (chain_slot == turn_slot);
  assign chain_ok = chain_valid && slot_active[chain_slot] && (tail[chain_slot] == chain_index)
      && (chain_turn ? (free_any && !advance && !reread) : (free_count > FREE_W'(unsigned'(1))))
      && can_chain(
      queue_count[chain_slot], chain_index, buf_seen, buf_header
  );

  always_comb begin
    grow_valid = 1'b0;
    grow_slot  = turn_slot;
    grow_leaf  = buf_header[tail[turn_slot]].next;
    if (turn_active && slot_active[turn_slot] && free_any && !advance && !reread && can_chain(
            queue_count[turn_slot], tail[turn_slot], buf_seen, buf_header
        )) begin
      grow_valid = 1'b1;
    end else if (chain_ok) begin
      grow_valid = 1'b1;
      grow_slot  = chain_slot;
      grow_leaf  = buf_header[chain_index].next;
    end else if (slot_active[scan] && slot_wants[scan] && (free_count > FREE_W'(unsigned'(1)))
        && !(turn_active && (scan == turn_slot) && (advance || reread))) begin
      grow_slot = scan;
      if (queue_count[scan] == '0) begin
        grow_valid = 1'b1;
        grow_leaf  = slot_leaf[scan];
      end else if (can_chain(queue_count[scan], tail[scan], buf_seen, buf_header)) begin
        grow_valid = 1'b1;
        grow_leaf  = buf_header[tail[scan]].next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan <= '0;
    end else begin
      scan <= scan + drain_slot_t'(1);
    end
  end

  // read requests, oldest buffer index first among those waiting, then a new buffer directly
  logic issue_any;
  leaf_index_t issue_index;
  logic req_held;
  logic req_load;
  logic req_direct;
  leaf_index_t load_index;
  node_ptr_t load_leaf;
  drain_slot_t load_slot;

  always_comb begin
    issue_any   = 1'b0;
    issue_index = '0;
    for (int b = LEAF_BUFFERS - 1; b >= 0; b--) begin
      if (buf_state[b] == LEAF_ISSUE) begin
        issue_any   = 1'b1;
        issue_index = leaf_index_t'(b);
      end
    end
  end

  assign req_load   = (issue_any || grow_valid) && (!req_held || req_take);
  assign req_direct = req_load && !issue_any;
  assign load_index = issue_any ? issue_index : free_index;
  assign load_leaf  = issue_any ? buf_leaf[issue_index] : grow_leaf;
  assign load_slot  = issue_any ? buf_slot[issue_index] : grow_slot;
  assign req_valid  = req_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held <= 1'b0;
    end else if (req_load) begin
      req_held <= 1'b1;
    end else if (req_take) begin
      req_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_addr <= base_link_table + mem_addr_t'({load_leaf, 8'h00});
      req_tag  <= {LEAF_TAG, (MEM_TAG_W - LEAF_TAG_W)'(load_index)};
    end
  end

  // responses land in the buffer their tag names
  logic [1:0] rsp_beat;
  logic rsp_leaf;
  leaf_index_t rsp_index;

  assign rsp_leaf  = rsp_valid && (rsp_tag[MEM_TAG_W-1-:LEAF_TAG_W] == LEAF_TAG);
  assign rsp_index = rsp_tag[LEAF_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_beat <= '0;
    end else if (rsp_valid) begin
      rsp_beat <= rsp_last ? '0 : rsp_beat + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_valid <= 1'b0;
    end else begin
      chain_valid <= rsp_leaf && (rsp_beat == '0) && !buf_orphan[rsp_index];
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_leaf && (rsp_beat == '0)) begin
      chain_index <= rsp_index;
    end
  end

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LEAF_BUFFERS * BLOCK_BEATS)
  ) u_leaves (
      .clk  (clk),
      .we   (rsp_leaf),
      .waddr({rsp_index, rsp_beat}),
      .wdata(rsp_data),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // buffer and queue updates
  logic [DRAIN_SLOTS-1:0] flush;

  assign flush = ~slot_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < LEAF_BUFFERS; b++) begin
        buf_state[b]  <= LEAF_EMPTY;
        buf_orphan[b] <= 1'b0;
        buf_seen[b]   <= 1'b0;
      end
      for (int s = 0; s < DRAIN_SLOTS; s++) begin
        queue_count[s] <= '0;
      end
    end else begin
      // a response completes its buffer, or frees it when its slot has let it go
      if (rsp_leaf) begin
        if (rsp_beat == '0) begin
          buf_seen[rsp_index] <= !buf_orphan[rsp_index];
        end
        if (rsp_last) begin
          buf_state[rsp_index]  <= buf_orphan[rsp_index] ? LEAF_EMPTY : LEAF_READY;
          buf_orphan[rsp_index] <= 1'b0;
        end
      end

      if (req_load && issue_any) begin
        buf_state[issue_index] <= LEAF_READING;
        buf_seen[issue_index]  <= 1'b0;
      end

      // the turn's slot moves to its next leaf or reads its leaf again
      if (turn_active && advance) begin
        buf_state[cur_index]   <= LEAF_EMPTY;
        queue_count[turn_slot] <= queue_count[turn_slot] - QUEUE_W'(unsigned'(1));
        for (int k = 0; k < QUEUE - 1; k++) begin
          queue[turn_slot][k] <= queue[turn_slot][k+1];
        end
      end
      if (turn_active && reread) begin
        buf_state[cur_index] <= LEAF_ISSUE;
        buf_seen[cur_index]  <= 1'b0;
      end

      if (grow_valid) begin
        buf_state[free_index] <= req_direct ? LEAF_READING : LEAF_ISSUE;
        buf_slot[free_index] <= grow_slot;
        buf_leaf[free_index] <= grow_leaf;
        buf_seen[free_index] <= 1'b0;
        queue[grow_slot][queue_count[grow_slot]] <= free_index;
        queue_count[grow_slot] <= queue_count[grow_slot] + QUEUE_W'(unsigned'(1));
      end

      // a slot that has nothing to fetch lets its buffers go
      for (int s = 0; s < DRAIN_SLOTS; s++) begin
        if (flush[s]) begin
          queue_count[s] <= '0;
        end
      end
      for (int b = 0; b < LEAF_BUFFERS; b++) begin
        if ((buf_state[b] != LEAF_EMPTY) && flush[buf_slot[b]] && !buf_orphan[b]) begin
          // a read sent in this cycle is in flight too
          if (((buf_state[b] == LEAF_READING) || (req_load && (load_index == leaf_index_t'(b))))
              && !(rsp_leaf && rsp_last && (rsp_index == leaf_index_t'(b)))) begin
            buf_orphan[b] <= 1'b1;
          end else begin
            buf_state[b] <= LEAF_EMPTY;
          end
          buf_seen[b] <= 1'b0;
        end
      end
    end
  end

  // the limit is the stop known when the read is sent
  always_ff @(posedge clk) begin
    if (req_load) begin
      buf_limit[load_index] <= slot_stop[load_slot];
    end
    if (rsp_leaf && (rsp_beat == '0)) begin
      buf_header[rsp_index] <= leaf_header_t'(rsp_data[NODE_WORD_W-1:0]);
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // tag bits between the leaf tag and the buffer number stay zero
  logic unused;
  assign unused = ^rsp_tag[MEM_TAG_W-LEAF_TAG_W-1:LEAF_INDEX_W];
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
