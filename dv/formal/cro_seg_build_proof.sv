module cro_seg_build_proof
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_order_pkg::*;
#(
    parameter int SEGMENTS = 4,
    parameter int SEQ_BITS = 8,
    parameter int BUILD_CYCLES = 48,
    parameter int HELD = SEGMENTS + 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       grant_valid,
    input reserve_e   grant,
    input block_ptr_t block_ptr,
    input node_ptr_t  node_ptr,
    input seg_ptr_t   array_ptr,
    input logic       commit_done,
    input logic       close
);

  localparam int ENTRIES = SEGMENTS + 1;
  localparam int HALF = 1 << (SEQ_BITS - 2);
  localparam int FREES = 2 * SEGMENTS;

  typedef logic signed [SEQ_W-1:0] distance_t;

  logic started = 1'b0;
  logic ran = 1'b0;
  logic live;
  logic first;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    ran     <= started;
  end

  assign live  = started && rst_n;
  assign first = started && !ran;

  m_reset :
  assume property (@(posedge clk) rst_n == started);

  // builder under test, its reservation queue cut away (fifo_head, r_done, r_outcome are free)
  logic        commit_valid;
  seg_commit_t commit;
  logic        block_pop;
  logic        node_pop;
  logic        root_free_valid;
  node_ptr_t   root_free_node;

  /* verilator lint_off PINCONNECTEMPTY */
  cro_seg_back u_back (
      .clk               (clk),
      .rst_n             (rst_n),
      .build_valid       (1'b0),
      .build             ('0),
      .held              ('0),
      .room              (),
      .reserve_valid     (),
      .reserve_ready     (1'b1),
      .reserve_blocks    (),
      .reserve_nodes     (),
      .reserve_array     (),
      .reserve_quota     (),
      .reserve_dir_blocks(),
      .reserve_flow_id   (),
      .reserve_dir       (),
      .reserve_seq       (),
      .reserve_length    (),
      .grant_valid       (grant_valid),
      .grant             (grant),
      .block_pop         (block_pop),
      .block_ptr         (block_ptr),
      .node_pop          (node_pop),
      .node_ptr          (node_ptr),
      .array_pop         (),
      .array_ptr         (array_ptr),
      .alloc_valid       (),
      .alloc_ready       (1'b1),
      .alloc_plan        ('0),
      .alloc_seq         ('0),
      .alloc_first       ('0),
      .item_valid        (),
      .item              (),
      .head_valid        (),
      .head_plan         (),
      .head              (),
      .root_free_valid   (root_free_valid),
      .root_free_ready   (1'b1),
      .root_free_plan    (),
      .root_free_node    (root_free_node),
      .commit_valid      (commit_valid),
      .commit            (commit),
      .commit_ready      (1'b1),
      .commit_done       (commit_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the operation the builder takes, decided as the array pipe decides it
  logic           take;
  seg_build_t     offered;
  store_outcome_e offered_outcome;
  decide_t        decision;

  assign take            = live && u_back.g_idle && u_back.r_done;
  assign offered         = u_back.fifo_head;
  assign offered_outcome = u_back.r_outcome;

  // One operation, taken in the first cycle after reset. The builder sets every register it
  // reads at its next take, and the others start free, so this covers any later build.
  m_one_build :
  assume property (@(posedge clk) u_back.r_done == first);

  cro_seg_decide #(
      .SEGMENTS(SEGMENTS),
      .SEQ_BITS(SEQ_BITS)
  ) u_decide (
      .next_seq(offered.header.next_seq),
      .seq     (offered.op.seq),
      .length  (offered.op.length),
      .count   (offered.header.count),
      .entries (offered.entries),
      .close   (close),
      .decision(decision)
  );

  function automatic logic serial_lt(seq_t a, seq_t b);
    return serial_before(a, b, SEQ_BITS);
  endfunction

  // every point of the array and the packet within a quarter of the number space of the
  // in-order point, so the array stays inside half of it whatever the packet does
  function automatic logic near(seq_t value, seq_t point);
    distance_t distance;
    distance = distance_t'(value - point);
    return value[SEQ_W-1:SEQ_BITS+2] == '0 && distance >= -distance_t'(HALF) &&
        distance < distance_t'(HALF);
  endfunction

  function automatic logic in_window(seg_build_t build);
    logic result;
    result = near(build.op.seq, build.header.next_seq) &&
        near(build.op.seq + seq_t'(build.op.length), build.header.next_seq) &&
        !serial_lt(build.op.seq, build.header.next_seq);
    for (int i = 0; i < ENTRIES; i++) begin
      if (SEG_COUNT_W'(i) < build.header.count) begin
        result &= build.entries[i].length[SEG_LENGTH_W-1:SEQ_BITS-1] == '0 &&
            near(build.entries[i].start, build.header.next_seq) &&
            near(seg_stop(build.entries[i]), build.header.next_seq);
      end
    end
    return result;
  endfunction

  // The order task takes the decision of cro_seg_decide on an ordered array. Every sum and
  // compare of sequence numbers in the builder is a difference, so the in-order point is placed
  // in 256 to 511 without loss.
  logic decided;

  assign decided = offered.header.next_seq[SEQ_W-1:8] == 24'd1 &&
      ordered_at(offered.entries, offered.header.count, ENTRIES, SEQ_BITS,
                 offered.header.next_seq) && in_window(offered) &&
      offered.decision == decision && !decision.ninth && !decision.too_long;

  // The ownership task takes any decision that names a run of present segments, or a free
  // place for a new one, with runs of new bytes short enough for one block each.
  logic shaped;

  always_comb begin
    shaped = offered.header.count <= SEG_COUNT_W'(ENTRIES) &&
        offered.op.length[FRAME_LEN_W-1:SEQ_BITS-1] == '0 &&
        offered.decision.pre_len[FRAME_LEN_W-1:SEQ_BITS-1] == '0 &&
        offered.decision.post_len[FRAME_LEN_W-1:SEQ_BITS-1] == '0;
    for (int i = 0; i < ENTRIES; i++) begin
      shaped &= offered.decision.gap_len[i][FRAME_LEN_W-1:SEQ_BITS-1] == '0;
    end
    if (offered.decision.touch_any) begin
      shaped &= offered.decision.first <= offered.decision.last &&
          SEG_COUNT_W'(offered.decision.last) < offered.header.count;
      for (int i = 0; i < ENTRIES; i++) begin
        shaped &= !offered.decision.merge_pack[i] ||
            (SEG_INDEX_W'(i) > offered.decision.first && SEG_INDEX_W'(i) <= offered.decision.last);
      end
    end else begin
      shaped &= offered.decision.insert <= offered.header.count &&
          offered.header.count < SEG_COUNT_W'(ENTRIES);
    end
  end

  logic offer_ok;

`ifdef CRO_PROOF_OWNERSHIP
  assign offer_ok = offered.header.count <= SEG_COUNT_W'(HELD) && shaped &&
      owned_once(offered.entries, offered.header.count, ENTRIES) && small_pointers(offered) &&
      !(offered_outcome == STORE_DONE && offered.decision.root_full);
`else
  assign offer_ok = offered.header.count <= SEG_COUNT_W'(HELD) && decided &&
      !(offered_outcome == STORE_DONE && decision.root_full);
`endif

  m_offer :
  assume property (@(posedge clk) !take || offer_ok);

  // Pointers are only copied and compared for equality, so small numbers lose nothing: the
  // array holds numbers below 32 and the pool hands out rising numbers from 32.
  function automatic logic small_pointers(seg_build_t build);
    logic result;
    result = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      result &= build.entries[i].root < node_ptr_t'(32) &&
          build.entries[i].head_leaf < node_ptr_t'(32) &&
          build.entries[i].tail_leaf < node_ptr_t'(32) &&
          build.entries[i].tail_block < block_ptr_t'(32);
    end
    return result;
  endfunction

  node_ptr_t  last_node;
  block_ptr_t last_block;

  always_ff @(posedge clk) begin
    if (take) begin
      last_node  <= node_ptr_t'(31);
      last_block <= block_ptr_t'(31);
    end else begin
      if (node_pop) begin
        last_node <= node_ptr;
      end
      if (block_pop) begin
        last_block <= block_ptr;
      end
    end
  end

  m_node_fresh :
  assume property (@(posedge clk)
      !live || !node_pop || (node_ptr > last_node && node_ptr < node_ptr_t'(64)));
  m_block_fresh :
  assume property (@(posedge clk)
      !live || !block_pop || (block_ptr > last_block && block_ptr < block_ptr_t'(64)));

  // nodes a merge returns, as found in the plan builder
  node_ptr_t [FREES-1:0] freed;
  logic      [FREES-1:0] freed_valid;

  always_ff @(posedge clk) begin
    if (!live || take) begin
      freed_valid <= '0;
    end else if (root_free_valid) begin
      freed_valid <= {freed_valid[FREES-2:0], 1'b1};
      freed       <= {freed[FREES-2:0], root_free_node};
    end
  end

  logic freed_kept;

  always_comb begin
    freed_kept = 1'b0;
    for (int f = 0; f < FREES; f++) begin
      freed_kept |= freed_valid[f] && names_node(commit.entries, commit.count, ENTRIES, freed[f]);
    end
  end

  // cycles since the builder took its operation
  logic [7:0] busy = '0;

  always_ff @(posedge clk) begin
    if (!live || u_back.g_idle) begin
      busy <= '0;
    end else begin
      busy <= busy + 8'(busy != '1);
    end
  end

  logic stored;

  assign stored = live && commit_valid && u_back.g_outcome == STORE_DONE;

`ifndef CRO_PROOF_OWNERSHIP
  a_commit_ordered :
  assert property (@(posedge clk)
      !stored || ordered_at(commit.entries, commit.count, ENTRIES, SEQ_BITS,
                            u_back.g.header.next_seq));
`endif
`ifndef CRO_PROOF_ORDER
  a_commit_owned :
  assert property (@(posedge clk) !stored || owned_once(commit.entries, commit.count, ENTRIES));
  a_commit_freed :
  assert property (@(posedge clk) !stored || !freed_kept);
`endif
  a_commit_head :
  assert property (@(posedge clk)
      !stored || u_back.g.header.count == '0 || commit.count != '0);
  a_build_bound :
  assert property (@(posedge clk) !live || busy < 8'(BUILD_CYCLES));

  c_stored :
  cover property (@(posedge clk) stored && commit.count != '0);
  c_merged :
  cover property (@(posedge clk) stored && commit.count < u_back.g.header.count);
  c_long :
  cover property (@(posedge clk) live && busy == 8'(BUILD_CYCLES - 8));
  c_merged_all :
  cover property (@(posedge clk) stored && commit.count == SEG_COUNT_W'(1) &&
      u_back.g.header.count == SEG_COUNT_W'(ENTRIES));

endmodule
