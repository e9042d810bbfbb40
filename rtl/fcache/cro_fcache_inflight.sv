module cro_fcache_inflight
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // a line between its data read and its write-back
    input  logic        push,
    input  fcache_set_t push_set,
    input  way_t        push_way,
    // write-backs may come in any order, so each names its line
    input  logic        pop,
    input  fcache_set_t pop_set,
    input  way_t        pop_way,
    input  logic        pop_delete,
    input  fcache_set_t busy_set,
    output way_mask_t   busy,
    // lines of deleted records, offered for eviction
    output logic        drop_valid,
    output fcache_set_t drop_set,
    output way_t        drop_way,
    input  logic        drop_taken,
    output logic        dropping_any,
    // the drop at T, which waits for an unpin while its line is pinned
    input  logic        drop_end,
    input  way_t        drop_end_way,
    input  logic        drop_end_pinned,
    input  logic        unpin
);

  logic        [  INFLIGHT-1:0] used;
  logic        [  INFLIGHT-1:0] dropping;
  logic        [  INFLIGHT-1:0] ready;
  logic        [  INFLIGHT-1:0] waiting;
  logic        [  INFLIGHT-1:0] drop_match;
  logic        [  INFLIGHT-1:0] drop_done;
  fcache_set_t                  line_set      [INFLIGHT];
  way_t                         line_way      [INFLIGHT];
  logic        [INFLIGHT_W-1:0] free_index;
  logic        [  INFLIGHT-1:0] pop_match;
  logic        [  INFLIGHT-1:0] drop_start;
  logic        [  INFLIGHT-1:0] drop_wait;
  logic                         drop_found;
  logic        [INFLIGHT_W-1:0] drop_next;
  logic        [INFLIGHT_W-1:0] drop_index;

  always_comb begin
    busy = '0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (used[i] && !dropping[i] && line_set[i] == busy_set) begin
        busy[line_way[i]] = 1'b1;
      end
    end
  end

  // first free entry, and the entry of the written-back line
  always_comb begin
    free_index = '0;
    for (int i = INFLIGHT - 1; i >= 0; i--) begin
      if (!used[i]) begin
        free_index = INFLIGHT_W'(unsigned'(i));
      end
    end
    for (int i = 0; i < INFLIGHT; i++) begin
      pop_match[i] = pop && used[i] && !dropping[i] && line_set[i] == pop_set &&
          line_way[i] == pop_way;
      drop_start[i] = pop_match[i] && pop_delete;
      drop_match[i] = drop_end && dropping[i] && !ready[i] && !waiting[i] &&
          line_set[i] == busy_set && line_way[i] == drop_end_way;
      drop_done[i] = drop_match[i] && !drop_end_pinned;
    end
  end

  // A deleted record keeps its entry until its drop has passed T, so that its way or stash slot
  // is freed now rather than when the set next replaces the line. A drop that finds its line
  // pinned by a displacement chain is offered again after the next unpin, because an eviction
  // before the chain ends could reach DRAM ahead of the engine's write of the moved record.
  always_comb begin
    drop_wait = dropping & ready;
    if (drop_valid) begin
      drop_wait[drop_index] = 1'b0;
    end
    drop_found = 1'b0;
    drop_next  = '0;
    for (int i = INFLIGHT - 1; i >= 0; i--) begin
      if (drop_wait[i]) begin
        drop_found = 1'b1;
        drop_next  = INFLIGHT_W'(unsigned'(i));
      end
    end
  end

  assign dropping_any = dropping != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used       <= '0;
      dropping   <= '0;
      ready      <= '0;
      waiting    <= '0;
      drop_valid <= 1'b0;
    end else begin
      used     <= used & ~(pop_match & ~drop_start) & ~drop_done;
      dropping <= (dropping | drop_start) & ~drop_done;
      ready    <= ready | drop_start | (waiting & {INFLIGHT{unpin}}) |
          (drop_match & {INFLIGHT{drop_end_pinned && unpin}});
      waiting  <= (waiting & {INFLIGHT{!unpin}}) |
          (drop_match & {INFLIGHT{drop_end_pinned && !unpin}});
      if (push) begin
        used[free_index] <= 1'b1;
      end
      if (drop_valid && drop_taken) begin
        ready[drop_index] <= 1'b0;
      end
      if (!drop_valid || drop_taken) begin
        drop_valid <= drop_found;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      line_set[free_index] <= push_set;
      line_way[free_index] <= push_way;
    end
    if (!drop_valid || drop_taken) begin
      drop_index <= drop_next;
      drop_set   <= line_set[drop_next];
      drop_way   <= line_way[drop_next];
    end
  end

endmodule
