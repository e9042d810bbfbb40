module cro_emit_drain
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input mem_addr_t        base_block_pool,
    input mem_addr_t        base_link_table,
    input logic      [15:0] quantum_bytes,

    input logic     [           31:0] delivered_packets,
    input logic     [SIDE_QUEUES-1:0] side_bound,
    input flow_id_t [SIDE_QUEUES-1:0] side_flow_id,
    input logic     [SIDE_QUEUES-1:0] side_dir,

    cro_drain_if.lane    drain,
    cro_req_if.source    done,
    cro_mem_rd_if.client mem_rd,
    cro_free_if.source   free,

    output logic  beat_valid,
    output beat_t beat,
    output logic  beat_more,
    output logic  beat_ctx_valid,
    output seq_t  beat_gap_bytes,
    input  logic  beat_pop
);

  // slot table
  slot_state_e [DRAIN_SLOTS-1:0] slot_state;
  flow_id_t [DRAIN_SLOTS-1:0] slot_flow_id;
  logic [DRAIN_SLOTS-1:0] slot_dir;
  logic [DRAIN_SLOTS-1:0] slot_ctx_valid;
  seq_t [DRAIN_SLOTS-1:0] slot_gap_bytes;
  seq_t [DRAIN_SLOTS-1:0] slot_stop;
  seg_ptr_t [DRAIN_SLOTS-1:0] slot_seg_ptr;
  logic [DRAIN_SLOTS-1:0] slot_leafless;
  logic [DRAIN_SLOTS-1:0] slot_end_of_stream;
  logic [DRAIN_SLOTS-1:0] slot_abort;
  logic [DRAIN_SLOTS-1:0] slot_ended;
  logic [DRAIN_SLOTS-1:0][31:0] slot_cut_count;
  logic [DRAIN_SLOTS-1:0] slot_eligible;
  drain_pos_t [DRAIN_SLOTS-1:0] slot_pos;
  logic [DRAIN_SLOTS-1:0] slot_done_sent;
  pending_t [DRAIN_SLOTS-1:0] slot_pending;
  logic [DRAIN_SLOTS-1:0] slot_closing;
  logic [DRAIN_SLOTS-1:0] slot_free_block;
  logic [DRAIN_SLOTS-1:0] slot_free_leaf;

  // pops fill the lowest free slot
  logic pop_any;
  drain_slot_t pop_slot;
  logic pop_take;

  always_comb begin
    pop_any  = 1'b0;
    pop_slot = '0;
    for (int s = DRAIN_SLOTS - 1; s >= 0; s--) begin
      if (slot_state[s] == SLOT_FREE) begin
        pop_any  = 1'b1;
        pop_slot = drain_slot_t'(s);
      end
    end
  end

  assign drain.pop_ready = rst_n && pop_any;
  assign pop_take = drain.pop_valid && drain.pop_ready;

  // extensions and finishes, registered, matched by direction
  logic extend_valid;
  flow_id_t extend_flow_id;
  logic extend_dir;
  seq_t extend_stop;
  logic extend_end_of_stream;
  logic extend_abort;
  logic finish_valid;
  flow_id_t finish_flow_id;
  logic finish_dir;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extend_valid <= 1'b0;
      finish_valid <= 1'b0;
    end else begin
      extend_valid <= drain.extend_valid;
      finish_valid <= drain.finish_valid;
    end
  end

  always_ff @(posedge clk) begin
    extend_flow_id       <= drain.extend_flow_id;
    extend_dir           <= drain.extend_dir;
    extend_stop          <= drain.extend_stop;
    extend_end_of_stream <= drain.extend_end_of_stream;
    extend_abort         <= drain.extend_abort;
    finish_flow_id       <= drain.finish_flow_id;
    finish_dir           <= drain.finish_dir;
  end

  logic [DRAIN_SLOTS-1:0] extend_hit;
  logic [DRAIN_SLOTS-1:0] finish_hit;

  always_comb begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      extend_hit[s] = extend_valid && (slot_state[s] != SLOT_FREE) && !slot_closing[s]
          && (slot_flow_id[s] == extend_flow_id) && (slot_dir[s] == extend_dir);
      finish_hit[s] = finish_valid && (slot_state[s] != SLOT_FREE) && !slot_closing[s]
          && (slot_flow_id[s] == finish_flow_id) && (slot_dir[s] == finish_dir);
    end
  end

  // a slot waits until the lane has delivered the cut-through packets counted at its creation
  always_ff @(posedge clk) begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      slot_eligible[s] <= !(pop_take && (pop_slot == drain_slot_t'(s)))
          && ((delivered_packets - slot_cut_count[s]) < 32'h8000_0000);
    end
  end

  // candidate for the next turn, round robin, and never a direction with a side queue
  logic [DRAIN_SLOTS-1:0] slot_active;
  logic [DRAIN_SLOTS-1:0] slot_leaf_ready;
  logic [DRAIN_SLOTS-1:0] ready_mask;
  logic candidate_valid;
  drain_slot_t candidate;
  drain_slot_t pointer;
  logic pick_valid;
  logic pick_take;
  logic side_hit;
  logic found;
  drain_slot_t found_slot;

  always_comb begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      slot_active[s] = (slot_state[s] == SLOT_READY) || (slot_state[s] == SLOT_FETCH);
      ready_mask[s] = (slot_state[s] == SLOT_READY) && slot_eligible[s] && slot_leaf_ready[s]
          && !(pick_take && (candidate == drain_slot_t'(s)));
    end
    found      = 1'b0;
    found_slot = pointer;
    for (int k = DRAIN_SLOTS - 1; k >= 0; k--) begin
      if (ready_mask[pointer+drain_slot_t'(k)]) begin
        found      = 1'b1;
        found_slot = pointer + drain_slot_t'(k);
      end
    end
  end

  always_comb begin
    side_hit = 1'b0;
    for (int q = 0; q < SIDE_QUEUES; q++) begin
      if (side_bound[q] && (side_flow_id[q] == slot_flow_id[candidate])
          && (side_dir[q] == slot_dir[candidate])) begin
        side_hit = 1'b1;
      end
    end
  end

  assign pick_valid = candidate_valid && (slot_state[candidate] == SLOT_READY) && !side_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
      pointer         <= '0;
    end else begin
      candidate_valid <= found;
      if (pick_take || (candidate_valid && side_hit)) begin
        pointer <= candidate + drain_slot_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    candidate <= found_slot;
  end

  // fetch engine and delivery ring
  logic back_valid;
  drain_slot_t back_slot;
  drain_pos_t back_pos;
  logic back_issued;
  logic piece_valid;
  logic piece_ready;
  piece_t piece;
  logic ring_release;
  logic leaf_free_valid;
  logic leaf_free_ready;
  node_ptr_t leaf_free_ptr;
  logic stop_delivered;
  drain_slot_t stop_slot;
  logic block_free_valid;
  logic block_free_ready;
  block_ptr_t block_free_ptr;

  cro_emit_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .base_block_pool   (base_block_pool),
      .base_link_table   (base_link_table),
      .quantum_bytes     (quantum_bytes),
      .pick_valid        (pick_valid),
      .pick_slot         (candidate),
      .pick_take         (pick_take),
      .others_waiting    (pick_valid),
      .slot_active       (slot_active),
      .slot_leaf_ready   (slot_leaf_ready),
      .slot_pos          (slot_pos),
      .slot_stop         (slot_stop),
      .slot_end_of_stream(slot_end_of_stream),
      .slot_abort        (slot_abort),
      .slot_ended        (slot_ended),
      .back_valid        (back_valid),
      .back_slot         (back_slot),
      .back_pos          (back_pos),
      .back_issued       (back_issued),
      .piece_valid       (piece_valid),
      .piece_ready       (piece_ready),
      .piece             (piece),
      .ring_release      (ring_release),
      .leaf_free_valid   (leaf_free_valid),
      .leaf_free_ready   (leaf_free_ready),
      .leaf_free_ptr     (leaf_free_ptr),
      .req_valid         (mem_rd.req_valid),
      .req_ready         (mem_rd.req_ready),
      .req_addr          (mem_rd.req_addr),
      .req_beats         (mem_rd.req_beats),
      .req_tag           (mem_rd.req_tag),
      .rsp_valid         (mem_rd.rsp_valid),
      .rsp_data          (mem_rd.rsp_data),
      .rsp_tag           (mem_rd.rsp_tag),
      .rsp_last          (mem_rd.rsp_last)
  );

  cro_emit_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .piece_valid   (piece_valid),
      .piece_ready   (piece_ready),
      .piece         (piece),
      .rsp_valid     (mem_rd.rsp_valid),
      .rsp_data      (mem_rd.rsp_data),
      .rsp_tag       (mem_rd.rsp_tag),
      .rsp_last      (mem_rd.rsp_last),
      .slot_flow_id  (slot_flow_id),
      .slot_dir      (slot_dir),
      .slot_ctx_valid(slot_ctx_valid),
      .ring_release  (ring_release),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_more     (beat_more),
      .beat_ctx_valid(beat_ctx_valid),
      .beat_pop      (beat_pop),
      .stop_delivered(stop_delivered),
      .stop_slot     (stop_slot),
      .free_valid    (block_free_valid),
      .free_ready    (block_free_ready),
      .free_ptr      (block_free_ptr)
  );

  // gap length of the head beat's slot
  assign beat_gap_bytes = slot_gap_bytes[stop_slot];

  // drain-done reports, one at a time
  logic [DRAIN_SLOTS-1:0] done_ready_mask;
  logic done_any;
  drain_slot_t done_slot;
  logic done_load;

  always_comb begin
    done_any  = 1'b0;
    done_slot = '0;
    for (int s = DRAIN_SLOTS - 1; s >= 0; s--) begin
      done_ready_mask[s] = (slot_state[s] == SLOT_ISSUED) && (slot_pending[s] == '0)
          && !slot_done_sent[s] && !slot_closing[s];
      if (done_ready_mask[s]) begin
        done_any  = 1'b1;
        done_slot = drain_slot_t'(s);
      end
    end
  end

  logic done_held;

  assign done_load  = done_any && (!done_held || done.ready);
  assign done.valid = rst_n && done_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_held <= 1'b0;
    end else if (done_load) begin
      done_held <= 1'b1;
    end else if (done.ready) begin
      done_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done.req <= '{
          source: SOURCE_DRAIN,
          key: '0,
          flow_id: slot_flow_id[done_slot],
          dir: slot_dir[done_slot],
          seq: slot_stop[done_slot],
          detail: drain_done_t'{
              spare: '0,
              leafless: slot_leafless[done_slot],
              abort: slot_abort[done_slot],
              end_of_stream: slot_end_of_stream[done_slot],
              seg_ptr: slot_seg_ptr[done_slot]
          }
      };
    end
  end

  // block frees first, then leaves left behind, then a finished slot's tail
  logic free_room;
  logic [DRAIN_SLOTS-1:0] close_mask;
  logic close_any;
  drain_slot_t close_slot;
  logic close_load;

  logic free_held;

  assign free_room = !free_held || free.ready;
  assign free.valid = rst_n && free_held;
  assign block_free_ready = free_room;
  assign leaf_free_ready = free_room && !block_free_valid;

  always_comb begin
    close_any  = 1'b0;
    close_slot = '0;
    for (int s = DRAIN_SLOTS - 1; s >= 0; s--) begin
      close_mask[s] = slot_free_block[s] || slot_free_leaf[s];
      if (close_mask[s]) begin
        close_any  = 1'b1;
        close_slot = drain_slot_t'(s);
      end
    end
  end

  assign close_load = free_room && !block_free_valid && !leaf_free_valid && close_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_held <= 1'b0;
    end else if (free_room) begin
      free_held <= block_free_valid || leaf_free_valid || close_any;
    end
  end

  always_ff @(posedge clk) begin
    if (free_room) begin
      if (block_free_valid) begin
        free.kind <= FREE_BLOCK;
        free.ptr  <= block_free_ptr;
      end else if (leaf_free_valid) begin
        free.kind <= FREE_NODE;
        free.ptr  <= block_ptr_t'(leaf_free_ptr);
      end else if (slot_free_block[close_slot]) begin
        free.kind <= FREE_BLOCK;
        free.ptr  <= slot_pos[close_slot].tail_block;
      end else begin
        free.kind <= FREE_NODE;
        free.ptr  <= block_ptr_t'(slot_pos[close_slot].leaf);
      end
    end
  end

  // slot updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < DRAIN_SLOTS; s++) begin
        slot_state[s]      <= SLOT_FREE;
        slot_done_sent[s]  <= 1'b0;
        slot_pending[s]    <= '0;
        slot_closing[s]    <= 1'b0;
        slot_free_block[s] <= 1'b0;
        slot_free_leaf[s]  <= 1'b0;
        slot_ended[s]      <= 1'b0;
      end
    end else begin
      for (int s = 0; s < DRAIN_SLOTS; s++) begin
        if (back_valid && (back_slot == drain_slot_t'(s))) begin
          slot_state[s] <= (back_issued && (back_pos.cur == slot_stop[s])) ? SLOT_ISSUED :
              SLOT_READY;
        end
        if (pick_take && (candidate == drain_slot_t'(s))) begin
          slot_state[s] <= SLOT_FETCH;
        end
        if (extend_hit[s]) begin
          slot_done_sent[s] <= 1'b0;
          if ((slot_state[s] == SLOT_ISSUED)
              || (back_valid && (back_slot == drain_slot_t'(s)))) begin
            slot_state[s] <= SLOT_READY;
          end
        end
        if (done_load && (done_slot == drain_slot_t'(s)) && !extend_hit[s]) begin
          slot_done_sent[s] <= 1'b1;
        end

        slot_pending[s] <= slot_pending[s] + PENDING_W'(piece_valid && piece_ready
            && piece.reaches_stop && (piece.slot == drain_slot_t'(s)))
            - PENDING_W'(stop_delivered && (stop_slot == drain_slot_t'(s)));
        if (piece_valid && piece_ready && (piece.slot == drain_slot_t'(s))
            && (piece.end_of_stream || piece.aborted)) begin
          slot_ended[s] <= 1'b1;
        end

        // a finish frees the tail block and tail leaf, then the slot
        if (finish_hit[s]) begin
          slot_closing[s]    <= 1'b1;
          slot_free_block[s] <= slot_pos[s].tail_kept;
          slot_free_leaf[s]  <= !slot_leafless[s];
        end
        if (close_load && (close_slot == drain_slot_t'(s))) begin
          if (slot_free_block[s]) begin
            slot_free_block[s] <= 1'b0;
          end else begin
            slot_free_leaf[s] <= 1'b0;
          end
        end
        if (slot_closing[s] && !slot_free_block[s] && !slot_free_leaf[s]) begin
          slot_state[s]   <= SLOT_FREE;
          slot_closing[s] <= 1'b0;
        end

        if (pop_take && (pop_slot == drain_slot_t'(s))) begin
          slot_state[s]     <= SLOT_READY;
          slot_done_sent[s] <= 1'b0;
          slot_pending[s]   <= '0;
          slot_ended[s]     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DRAIN_SLOTS; s++) begin
      if (pop_take && (pop_slot == drain_slot_t'(s))) begin
        slot_flow_id[s] <= drain.pop.flow_id;
        slot_dir[s] <= drain.pop.dir;
        slot_ctx_valid[s] <= drain.pop.ctx_valid;
        slot_gap_bytes[s] <= drain.pop.gap_bytes;
        slot_stop[s] <= drain.pop.stop;
        slot_seg_ptr[s] <= drain.pop.seg_ptr;
        slot_leafless[s] <= drain.pop.entry == '0;
        slot_end_of_stream[s] <= drain.pop.end_of_stream;
        slot_abort[s] <= drain.pop.abort;
        slot_cut_count[s] <= drain.pop.cut_count;
        slot_pos[s] <= '{
            leaf: drain.pop.leaf,
            word: drain.pop.entry,
            skip: block_bytes_t'(drain.pop.skip),
            cur: drain.pop.start,
            delta: drain.pop.offset - drain.pop.start,
            gap: drain.pop.gap,
            tail_kept: 1'b0,
            tail_block: '0
        };
      end else begin
        if (back_valid && (back_slot == drain_slot_t'(s))) begin
          slot_pos[s] <= back_pos;
        end
        if (extend_hit[s]) begin
          slot_stop[s]          <= extend_stop;
          slot_end_of_stream[s] <= extend_end_of_stream;
          slot_abort[s]         <= extend_abort;
        end
      end
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the dying flag belongs to cro_seg
  logic unused;
  assign unused = drain.pop.dying;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
