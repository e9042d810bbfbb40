module cro_seg_store_gram
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_store_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mem_addr_t                      base_block_pool,
    input  mem_addr_t                      base_link_table,
    // datagram plans of this port
    input  logic                           job_valid,
    output logic                           job_ready,
    input  gram_job_t                      job,
    output logic                           pending,
    output plan_t                          pending_plan,
    input  logic          [     PLANS-1:0] plan_issued,
    input  plan_seq_t                      plan_oldest,
    // payload buffer, held from the store stream between its packets
    output logic                           hold,
    input  logic                           granted,
    input  logic          [BUFFER_PTR_W:0] space,
    output logic                           write_valid,
    output data_t                          write_data,
    output logic                           push_valid,
    input  logic                           push_ready,
    output plan_t                          push_plan,
    output packet_beats_t                  push_beats,
    // chain reads, issued when the walk of the store engine leaves the read port free
    output logic                           read_valid,
    input  logic                           read_ready,
    output mem_addr_t                      read_addr,
    output mem_beats_t                     read_beats,
    input  logic                           rsp_valid,
    input  data_t                          rsp_data,
    input  logic                           rsp_last,
    // blocks and leaves of the chain, freed once read
    output logic                           free_valid,
    input  logic                           free_ready,
    output free_kind_e                     free_kind,
    output block_ptr_t                     free_ptr
);

  typedef enum logic [3:0] {
    G_IDLE,
    G_AFTER,
    G_LEAF_READ,
    G_LEAF_WAIT,
    G_LAST_READ,
    G_LAST_WAIT,
    G_CLAIM,
    G_BLOCK,
    G_BLOCK_WAIT,
    G_BLOCK_FREE,
    G_LEAF_FREE,
    G_TAIL,
    G_PUSH
  } gram_state_e;

  localparam int WORDS_PER_BEAT = DATA_W / NODE_WORD_W;
  localparam int BLOCK_INDEX_W = CHAIN_BLOCKS_W;

  typedef leaf_entry_t [WORDS_PER_BEAT-1:0] beat_entries_t;
  typedef logic [$clog2(LEAF_ENTRIES)-1:0] leaf_slot_t;

  gram_state_e                       state;
  plan_t                             plan;
  logic          [BLOCK_INDEX_W-1:0] count;
  frame_len_t                        length;
  logic                              after_valid;
  plan_seq_t                         after;
  node_ptr_t                         leaf;
  node_ptr_t                         leaf_next;
  block_ptr_t    [ LEAF_ENTRIES-1:0] blocks;
  logic          [              1:0] node_beat;
  logic          [BLOCK_INDEX_W-1:0] block;
  leaf_slot_t                        slot;
  frame_len_t                        ip_end;
  frame_len_t                        skip;
  packet_beats_t                     out_beats;
  packet_beats_t                     written;
  data_t                             previous;
  logic                              have_previous;
  logic                              chain_done;

  beat_entries_t                     rsp_entries;
  /* verilator lint_off UNUSEDSIGNAL */
  leaf_header_t                      rsp_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [BLOCK_INDEX_W-1:0] last_word;
  logic          [BLOCK_INDEX_W-1:0] start_block;
  logic          [              1:0] start_beat;
  logic          [ BEAT_BYTES_W-1:0] shift;
  logic                              leaf_end;

  // end of the ip payload, from the entry of the chain's last block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frame_len_t last_end(logic [BLOCK_INDEX_W-1:0] blocks_held, leaf_entry_t last);
    return frame_len_t'({blocks_held - 1'b1, 8'h00}) + frame_len_t'(last.first) +
        frame_len_t'(last.bytes);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_entries = beat_entries_t'(rsp_data);
  assign rsp_header = leaf_header_t'(rsp_data[NODE_WORD_W-1:0]);

  // word of the last block's entry, in the first leaf or in the second
  assign last_word = count > BLOCK_INDEX_W'(unsigned'(LEAF_ENTRIES)) ?
      count - BLOCK_INDEX_W'(unsigned'(LEAF_ENTRIES)) : count;

  // the kept bytes are the last length bytes of the ip payload
  assign start_block = BLOCK_INDEX_W'(skip >> $clog2(BLOCK_BYTES));
  assign start_beat = skip[$clog2(BLOCK_BYTES)-1:BEAT_BYTES_W];
  assign shift = skip[BEAT_BYTES_W-1:0];
  assign leaf_end = slot == leaf_slot_t'(unsigned'(LEAF_ENTRIES - 1));
  assign chain_done = block == count;

  assign job_ready = state == G_IDLE;

  // oldest datagram of the port not yet handed to the head stage
  assign pending = state != G_IDLE || job_valid;
  assign pending_plan = state == G_IDLE ? job.plan : plan;

  // reads
  always_comb begin
    read_valid = 1'b0;
    read_addr  = node_addr(base_link_table, leaf, 2'd0);
    read_beats = mem_beats_t'(BLOCK_BEATS - 1);
    case (state)
      G_LEAF_READ: begin
        read_valid = 1'b1;
      end
      G_LAST_READ: begin
        read_valid = 1'b1;
        read_addr  = node_addr(base_link_table, leaf_next, last_word[4:3]);
        read_beats = '0;
      end
      G_BLOCK: begin
        read_valid = !chain_done && block >= start_block;
        read_addr =
            block_addr(base_block_pool, blocks[slot], block == start_block ? start_beat : 2'd0);
        read_beats = mem_beats_t'(block == start_block ? 2'd3 - start_beat : 2'd3);
      end
      G_IDLE, G_AFTER, G_LEAF_WAIT, G_LAST_WAIT, G_CLAIM, G_BLOCK_WAIT, G_BLOCK_FREE, G_LEAF_FREE,
          G_TAIL, G_PUSH: begin
      end
      default: begin
      end
    endcase
  end

  // frees: blocks wholly before the kept bytes without a read, the others once read
  logic skip_free;
  logic block_freed;

  assign skip_free   = state == G_BLOCK && !chain_done && block < start_block;
  assign block_freed = (skip_free || state == G_BLOCK_FREE) && free_ready;

  always_comb begin
    free_valid = skip_free || state == G_BLOCK_FREE || state == G_LEAF_FREE;
    free_kind  = state == G_LEAF_FREE ? FREE_NODE : FREE_BLOCK;
    free_ptr   = state == G_LEAF_FREE ? block_ptr_t'(leaf) : blocks[slot];
  end

  // realigned beats, each from the tail of one raw beat and the head of the next
  data_t realigned;

  assign realigned = shift == '0 ? rsp_data : DATA_W'({rsp_data, previous} >> {shift, 3'b000});

  always_comb begin
    write_valid = 1'b0;
    write_data  = realigned;
    if (state == G_BLOCK_WAIT) begin
      write_valid = rsp_valid && (shift == '0 || have_previous) && written != out_beats;
    end else if (state == G_TAIL) begin
      write_valid = written != out_beats;
      write_data  = DATA_W'(previous >> {shift, 3'b000});
    end
  end

  assign push_valid = state == G_PUSH;
  assign push_plan  = plan;
  assign push_beats = out_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= G_IDLE;
      hold          <= 1'b0;
      have_previous <= 1'b0;
      written       <= '0;
    end else begin
      case (state)
        G_IDLE: begin
          if (job_valid) begin
            state <= G_AFTER;
          end
        end
        G_AFTER: begin
          if (!after_valid || plan_done(after, plan_oldest, plan_issued)) begin
            state <= G_LEAF_READ;
          end
        end
        G_LEAF_READ: begin
          if (read_ready) begin
            state <= G_LEAF_WAIT;
          end
        end
        G_LEAF_WAIT: begin
          if (rsp_valid && rsp_last) begin
            if (hold) begin
              state <= G_BLOCK;
            end else if (count > BLOCK_INDEX_W'(unsigned'(LEAF_ENTRIES))) begin
              state <= G_LAST_READ;
            end else begin
              state <= G_CLAIM;
            end
          end
        end
        G_LAST_READ: begin
          if (read_ready) begin
            state <= G_LAST_WAIT;
          end
        end
        G_LAST_WAIT: begin
          if (rsp_valid) begin
            state <= G_CLAIM;
          end
        end
        G_CLAIM: begin
          hold <= 1'b1;
          if (hold && granted && space >= (BUFFER_PTR_W + 1)'(out_beats)) begin
            state         <= G_BLOCK;
            have_previous <= 1'b0;
            written       <= '0;
          end
        end
        G_BLOCK: begin
          if (chain_done) begin
            state <= G_LEAF_FREE;
          end else if (block_freed && leaf_end) begin
            state <= G_LEAF_FREE;
          end else if (!skip_free && read_ready) begin
            state <= G_BLOCK_WAIT;
          end
        end
        G_BLOCK_WAIT: begin
          if (rsp_valid) begin
            have_previous <= 1'b1;
            if (write_valid) begin
              written <= written + 1'b1;
            end
            if (rsp_last) begin
              state <= G_BLOCK_FREE;
            end
          end
        end
        G_BLOCK_FREE: begin
          if (free_ready) begin
            state <= leaf_end ? G_LEAF_FREE : G_BLOCK;
          end
        end
        G_LEAF_FREE: begin
          if (free_ready) begin
            state <= chain_done ? G_TAIL : G_LEAF_READ;
          end
        end
        G_TAIL: begin
          if (write_valid) begin
            written <= written + 1'b1;
          end
          state <= G_PUSH;
        end
        G_PUSH: begin
          if (push_ready) begin
            state <= G_IDLE;
            hold  <= 1'b0;
          end
        end
        default: state <= G_IDLE;
      endcase
    end
  end

  // chain position
  always_ff @(posedge clk) begin
    if (!rst_n || state == G_IDLE) begin
      block     <= '0;
      slot      <= '0;
      node_beat <= '0;
    end else begin
      if (block_freed) begin
        block <= block + 1'b1;
        slot  <= leaf_end ? '0 : slot + 1'b1;
      end
      if (state == G_LEAF_WAIT && rsp_valid) begin
        node_beat <= node_beat + 1'b1;
      end
      if (state == G_LEAF_FREE && free_ready) begin
        node_beat <= '0;
      end
    end
  end

  // the job and the block list of the current leaf
  always_ff @(posedge clk) begin
    case (state)
      G_IDLE: begin
        plan        <= job.plan;
        count       <= job.chain_blocks;
        length      <= job.length;
        after_valid <= job.after_valid;
        after       <= job.after;
        leaf        <= job.chain;
      end
      G_LEAF_WAIT: begin
        if (rsp_valid) begin
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            if ({node_beat, 3'(w)} != '0) begin
              blocks[{node_beat, 3'(w)}-1'b1] <= rsp_entries[w].block;
            end
            if (!hold && count <= BLOCK_INDEX_W'(unsigned'(LEAF_ENTRIES)) &&
                BLOCK_INDEX_W'({node_beat, 3'(w)}) == last_word) begin
              ip_end <= last_end(count, rsp_entries[w]);
            end
          end
          if (node_beat == '0 && !hold) begin
            leaf_next <= rsp_header.next;
          end
        end
      end
      G_LAST_WAIT: begin
        if (rsp_valid) begin
          ip_end <= last_end(count, rsp_entries[last_word[2:0]]);
        end
      end
      G_BLOCK_WAIT: begin
        if (rsp_valid) begin
          previous <= rsp_data;
        end
      end
      G_LEAF_FREE: begin
        if (free_ready) begin
          leaf <= leaf_next;
        end
      end
      G_AFTER, G_LEAF_READ, G_LAST_READ, G_CLAIM, G_BLOCK, G_BLOCK_FREE, G_TAIL, G_PUSH: begin
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == G_LAST_WAIT || state == G_LEAF_WAIT) begin
      out_beats <= packet_beats_t'((length + frame_len_t'(BEAT_BYTES - 1)) >> BEAT_BYTES_W);
    end
  end

  assign skip = ip_end - length;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = job.port;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
