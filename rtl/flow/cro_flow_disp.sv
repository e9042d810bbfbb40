module cro_flow_disp
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  cfg_t                             cfg,
    input  logic                             enable,
    // bucket reservations
    input  logic                             claim_valid,
    input  bucket_t                          claim_bucket,
    input  logic                             resolver_deciding,
    output logic         [        LOCKS-1:0] lock_valid,
    output bucket_t      [        LOCKS-1:0] lock_bucket,
    output logic         [       PROBES-1:0] take_valid,
    output bucket_t      [       PROBES-1:0] take_bucket,
    output logic                             from_valid,
    output logic         [      STASH_W-1:0] from_slot,
    // stash
    input  logic         [STASH_ENTRIES-1:0] stash_used,
    output logic         [      STASH_W-1:0] peek_slot,
    input  flow_key_t                        peek_key,
    output logic                             stash_read,
    output logic         [      STASH_W-1:0] stash_read_slot,
    input  flow_record_t                     stash_read_record,
    output logic                             stash_free,
    output logic         [      STASH_W-1:0] stash_free_slot,
    // dram
    output logic                             rd_valid,
    input  logic                             rd_ready,
    output mem_addr_t                        rd_addr,
    output mem_beats_t                       rd_beats,
    output mem_tag_t                         rd_tag,
    input  logic                             rsp_valid,
    input  logic                             rsp_mine,
    input  mem_tag_t                         rsp_tag,
    input  logic         [        WAY_W-1:0] rsp_way,
    input  logic                             rsp_last,
    input  flow_record_t                     rsp_record,
    output logic                             wr_valid,
    input  logic                             wr_ready,
    output mem_addr_t                        wr_addr,
    output flow_record_t                     wr_data,
    // cache
    output logic                             rehome_valid,
    input  logic                             rehome_ready,
    output flow_key_t                        rehome_key,
    output home_t                            rehome_from,
    output home_t                            rehome_to,
    output fcache_set_t                      rehome_set,
    input  logic                             ack_valid,
    input  logic                             ack_cached,
    input  flow_record_t                     ack_record,
    output logic                             unpin_valid,
    output flow_key_t                        unpin_key
);

  localparam mem_tag_t TAG_FIRST = 8'h80;
  localparam mem_tag_t TAG_SECOND = 8'h81;
  localparam mem_tag_t TAG_PROBE = 8'h90;
  localparam int PROBE_W = $clog2(PROBES);
  localparam int PATH_W = $clog2(CHAIN_MAX);
  localparam int KEY_ADDR_W = 1 + PROBE_W + WAY_W;
  localparam int COOL_CYCLES = 256;
  localparam int COOL_W = $clog2(COOL_CYCLES + 1);
  localparam int HASH_DELAY = 3;
  localparam logic [15:0] LFSR_SEED = 16'hace1;

  typedef enum logic [4:0] {
    D_IDLE,
    D_HASH,
    D_LOCK,
    D_READ_FIRST,
    D_READ_SECOND,
    D_COLLECT,
    D_DECIDE,
    D_PROBE_HASH,
    D_PROBE_LOCK,
    D_PROBE_READ,
    D_PROBE_COLLECT,
    D_EXTEND,
    D_EXTEND_WRITE,
    D_MOVES,
    D_COOL
  } state_e;

  state_e                        state;
  logic        [    STASH_W-1:0] pick;
  logic        [            1:0] hash_wait;
  flow_key_t                     hash_key;
  bucket_t                       hash_bucket1;
  bucket_t                       hash_bucket2;
  fcache_set_t                   hash_set;
  logic        [           15:0] lfsr;
  logic        [     COOL_W-1:0] cool;

  // mover
  logic        [    STASH_W-1:0] slot;
  flow_key_t                     mover_key;
  bucket_t                       bucket1;
  bucket_t                       bucket2;
  fcache_set_t                   mover_set;
  logic        [            1:0] got;
  logic        [BUCKET_WAYS-1:0] free1;
  logic        [BUCKET_WAYS-1:0] free2;

  // path: victim k sits in slot k and moves to slot k + 1, the mover goes to slot 0
  bucket_t                       path_bucket    [CHAIN_MAX+1];
  logic        [      WAY_W-1:0] path_way       [CHAIN_MAX+1];
  fcache_set_t                   path_set       [  CHAIN_MAX];
  logic        [    CHAIN_W-1:0] depth;

  // probes: the other bucket of every candidate victim is read at once
  logic        [    PROBE_W-1:0] probe_count;
  logic        [    PROBE_W+1:0] probe_step;
  logic        [    PROBE_W-1:0] group;
  bucket_t                       probe_bucket   [     PROBES];
  fcache_set_t                   probe_set      [     PROBES];
  logic        [BUCKET_WAYS-1:0] probe_free     [     PROBES];
  logic        [     PROBES-1:0] probe_locked;
  logic        [     PROBES-1:0] probe_pending;
  logic        [     PROBES-1:0] probe_got;
  logic        [     PROBES-1:0] probe_open;
  logic        [     PROBES-1:0] probe_spare;
  logic        [    PROBE_W-1:0] probe_issue;
  logic        [    PROBE_W-1:0] probe_capture;
  logic        [    PROBE_W-1:0] spare_pick;
  logic        [    PROBE_W-1:0] any_pick;
  logic        [    PROBE_W-1:0] chosen;
  logic                          chosen_free;
  logic        [    PROBE_W-1:0] rsp_probe;
  logic                          rsp_is_probe;
  bucket_t                       victim_bucket;
  bucket_t                       capture_other;

  // keys of the buckets read, two banks used by turns, and of the victims on the path
  logic        [ KEY_ADDR_W-1:0] key_read_addr;
  logic        [ KEY_ADDR_W-1:0] key_write_addr;
  logic                          key_write;
  flow_key_t                     candidate_key;

  // moves
  logic                          moves_start;
  logic                          moves_idle;
  logic                          moves_done;
  logic                          moves_placed;
  logic                          move_rd_valid;
  mem_addr_t                     move_rd_addr;
  mem_tag_t                      move_rd_tag;

  logic                          free_any;
  bucket_t                       free_bucket;
  logic        [      WAY_W-1:0] free_way;
  logic        [    STASH_W-1:0] next_pick;
  logic                          pick_found;

  function automatic logic [WAY_W-1:0] first_way(logic [BUCKET_WAYS-1:0] free);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int w = BUCKET_WAYS - 1; w >= 0; w--) begin
      if (free[w]) begin
        way = WAY_W'(unsigned'(w));
      end
    end
    return way;
  endfunction

  // first set bit at or after start, wrapping
  function automatic logic [PROBE_W-1:0] first_from(logic [PROBES-1:0] mask,
                                                    logic [PROBE_W-1:0] start);
    logic [PROBE_W-1:0] result;
    result = start;
    for (int i = PROBES - 1; i >= 0; i--) begin
      if (mask[start+PROBE_W'(unsigned'(i))]) begin
        result = start + PROBE_W'(unsigned'(i));
      end
    end
    return result;
  endfunction

  function automatic bucket_t victim_of(logic [PROBE_W-1:0] probe);
    if (depth == '0) begin
      return probe[PROBE_W-1] ? bucket2 : bucket1;
    end
    return path_bucket[depth];
  endfunction

  // next used stash slot after the last one tried
  always_comb begin
    pick_found = 1'b0;
    next_pick  = '0;
    for (int i = STASH_ENTRIES - 1; i >= 0; i--) begin
      if (stash_used[pick+STASH_W'(unsigned'(i))]) begin
        pick_found = 1'b1;
        next_pick  = pick + STASH_W'(unsigned'(i));
      end
    end
  end

  // first free way of the mover, bucket 1 ahead of bucket 2
  assign free_any    = free1 != '0 || free2 != '0;
  assign free_bucket = (free1 != '0) ? bucket1 : bucket2;
  assign free_way    = (free1 != '0) ? first_way(free1) : first_way(free2);

  cro_flow_hash u_hash (
      .clk    (clk),
      .advance(1'b1),
      .cfg    (cfg),
      .key    (hash_key),
      .bucket1(hash_bucket1),
      .bucket2(hash_bucket2),
      .set    (hash_set)
  );

  assign hash_key = (state == D_IDLE || state == D_HASH) ? mover_key : candidate_key;
  assign peek_slot = next_pick;

  // candidate victims: at depth 0 the mover's eight ways, later the four ways of the
  // bucket of the probe chosen one step before
  assign rsp_is_probe = rsp_tag[7:PROBE_W] == TAG_PROBE[7:PROBE_W];
  assign rsp_probe = rsp_tag[PROBE_W-1:0];
  assign key_write = rsp_valid && rsp_mine && (rsp_tag == TAG_FIRST || rsp_tag == TAG_SECOND ||
                                               rsp_is_probe);
  assign key_write_addr = rsp_is_probe ? {!depth[0], rsp_probe, rsp_way} :
      {1'b0, PROBE_W'(rsp_tag == TAG_SECOND), rsp_way};

  always_comb begin
    key_read_addr = {depth[0], group, probe_issue[WAY_W-1:0]};
    if (depth == '0) begin
      key_read_addr = {1'b0, PROBE_W'(probe_issue[PROBE_W-1:WAY_W]), probe_issue[WAY_W-1:0]};
    end
    if (state == D_EXTEND) begin
      key_read_addr = (depth == '0) ?
          {1'b0, PROBE_W'(chosen[PROBE_W-1:WAY_W]), chosen[WAY_W-1:0]} :
          {depth[0], group, chosen[WAY_W-1:0]};
    end
  end

  cro_ram_1r1w #(
      .WIDTH(FLOW_KEY_W),
      .DEPTH(2 ** KEY_ADDR_W)
  ) u_candidates (
      .clk  (clk),
      .we   (key_write),
      .waddr(key_write_addr),
      .wdata(rsp_record.fields.key),
      .re   (state == D_PROBE_HASH || state == D_EXTEND),
      .raddr(key_read_addr),
      .rdata(candidate_key)
  );

  // the victim of a probe moves from its own bucket to the probed one
  assign probe_capture = PROBE_W'(probe_step - (PROBE_W + 2)'(unsigned'(HASH_DELAY)));
  assign victim_bucket = (depth == '0) ?
      (probe_capture[PROBE_W-1] ? bucket2 : bucket1) : path_bucket[depth];
  assign capture_other = (hash_bucket1 == victim_bucket) ? hash_bucket2 : hash_bucket1;

  // a probe is dropped when its bucket is on the path or claimed
  always_comb begin
    for (int j = 0; j < PROBES; j++) begin
      probe_open[j] = PROBE_W'(unsigned'(j)) <= probe_count &&
          probe_bucket[j] != bucket1 && probe_bucket[j] != bucket2 &&
          !(claim_valid && claim_bucket == probe_bucket[j]);
      for (int k = 1; k <= CHAIN_MAX; k++) begin
        if (CHAIN_W'(unsigned'(k)) <= depth && path_bucket[k] == probe_bucket[j]) begin
          probe_open[j] = 1'b0;
        end
      end
      probe_spare[j] = probe_locked[j] && probe_free[j] != '0;
    end
  end

  // a probe with a free way ends the search, otherwise a random one is followed
  assign spare_pick = first_from(probe_spare, lfsr[PROBE_W-1:0]);
  assign any_pick = first_from(probe_locked, lfsr[PROBE_W-1:0]);
  assign probe_issue = (state == D_PROBE_READ) ? first_from(
      probe_pending, '0
  ) : PROBE_W'(probe_step);

  // locks
  assign lock_valid[0] = !(state inside {D_IDLE, D_HASH, D_LOCK, D_COOL});
  assign lock_valid[1] = lock_valid[0];
  assign lock_bucket[0] = bucket1;
  assign lock_bucket[1] = bucket2;
  for (genvar k = 1; k <= CHAIN_MAX; k++) begin : g_path_lock
    assign lock_valid[k+1]  = lock_valid[0] && CHAIN_W'(unsigned'(k)) <= depth;
    assign lock_bucket[k+1] = path_bucket[k];
  end
  for (genvar j = 0; j < PROBES; j++) begin : g_probe_lock
    assign lock_valid[2+CHAIN_MAX+j]  = probe_locked[j];
    assign lock_bucket[2+CHAIN_MAX+j] = probe_bucket[j];
  end

  always_comb begin
    take_valid = '0;
    for (int j = 0; j < PROBES; j++) begin
      take_bucket[j] = probe_bucket[j];
    end
    if (state == D_LOCK) begin
      take_valid[1:0] = {2{!resolver_deciding &&
          !(claim_valid && (claim_bucket == bucket1 || claim_bucket == bucket2))}};
      take_bucket[0] = bucket1;
      take_bucket[1] = bucket2;
    end else if (state == D_PROBE_LOCK && !resolver_deciding) begin
      take_valid = probe_open;
    end
  end

  assign from_valid = !(state inside {D_IDLE, D_HASH, D_COOL});
  assign from_slot = slot;

  // reads
  assign rd_valid = state inside {D_READ_FIRST, D_READ_SECOND} ||
      (state == D_PROBE_READ && probe_pending != '0) || move_rd_valid;
  always_comb begin
    rd_addr  = record_addr(cfg.base_flow_table, bucket1, '0);
    rd_beats = mem_beats_t'(BUCKET_WAYS - 1);
    rd_tag   = TAG_FIRST;
    if (state == D_READ_SECOND) begin
      rd_addr = record_addr(cfg.base_flow_table, bucket2, '0);
      rd_tag  = TAG_SECOND;
    end else if (state == D_PROBE_READ) begin
      rd_addr = record_addr(cfg.base_flow_table, probe_bucket[probe_issue], '0);
      rd_tag  = TAG_PROBE | mem_tag_t'(probe_issue);
    end else if (move_rd_valid) begin
      rd_addr  = move_rd_addr;
      rd_beats = '0;
      rd_tag   = move_rd_tag;
    end
  end

  // the chain is carried out by the move unit while every lock is held
  assign moves_start = state == D_MOVES && moves_idle;

  cro_flow_move u_move (
      .clk              (clk),
      .rst_n            (rst_n),
      .base             (cfg.base_flow_table),
      .start            (moves_start),
      .depth            (depth),
      .slot             (slot),
      .mover_key        (mover_key),
      .mover_set        (mover_set),
      .path_bucket      (path_bucket),
      .path_way         (path_way),
      .path_set         (path_set),
      .key_write        (state == D_EXTEND_WRITE),
      .key_index        (PATH_W'(depth)),
      .key_data         (candidate_key),
      .idle             (moves_idle),
      .done             (moves_done),
      .placed           (moves_placed),
      .stash_read       (stash_read),
      .stash_read_slot  (stash_read_slot),
      .stash_read_record(stash_read_record),
      .stash_free       (stash_free),
      .stash_free_slot  (stash_free_slot),
      .rd_valid         (move_rd_valid),
      .rd_ready         (rd_ready),
      .rd_addr          (move_rd_addr),
      .rd_tag           (move_rd_tag),
      .rsp_valid        (rsp_valid),
      .rsp_mine         (rsp_mine),
      .rsp_tag          (rsp_tag),
      .rsp_record       (rsp_record),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .rehome_valid     (rehome_valid),
      .rehome_ready     (rehome_ready),
      .rehome_key       (rehome_key),
      .rehome_from      (rehome_from),
      .rehome_to        (rehome_to),
      .rehome_set       (rehome_set),
      .ack_valid        (ack_valid),
      .ack_cached       (ack_cached),
      .ack_record       (ack_record),
      .unpin_valid      (unpin_valid),
      .unpin_key        (unpin_key)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= D_IDLE;
      pick  <= '0;
      cool  <= '0;
      depth <= '0;
    end else begin
      case (state)
        D_IDLE: begin
          depth <= '0;
          if (enable && pick_found) begin
            state <= D_HASH;
            pick  <= next_pick + STASH_W'(1'b1);
          end
        end
        D_HASH: begin
          if (hash_wait == 2'd2) begin
            state <= D_LOCK;
          end
        end
        D_LOCK: begin
          if (take_valid[0]) begin
            state <= D_READ_FIRST;
          end
        end
        D_READ_FIRST: begin
          if (rd_ready) begin
            state <= D_READ_SECOND;
          end
        end
        D_READ_SECOND: begin
          if (rd_ready) begin
            state <= D_COLLECT;
          end
        end
        D_COLLECT: begin
          if (got == 2'b11) begin
            state <= D_DECIDE;
          end
        end
        D_DECIDE: state <= free_any ? D_MOVES : D_PROBE_HASH;
        D_PROBE_HASH: begin
          if (probe_capture == probe_count && probe_step >= (PROBE_W + 2)'(unsigned'(HASH_DELAY))) begin
            state <= D_PROBE_LOCK;
          end
        end
        D_PROBE_LOCK: begin
          // a lookup being resolved may claim a probed bucket, so the locks wait for it
          if (!resolver_deciding) begin
            state <= (probe_open != '0) ? D_PROBE_READ : D_COOL;
            cool  <= COOL_W'(COOL_CYCLES);
          end
        end
        D_PROBE_READ: begin
          if (probe_pending == '0) begin
            state <= D_PROBE_COLLECT;
          end
        end
        D_PROBE_COLLECT: begin
          if (probe_got == probe_locked) begin
            if (probe_spare == '0 && depth == CHAIN_W'(unsigned'(CHAIN_MAX - 1))) begin
              state <= D_COOL;
              cool  <= COOL_W'(COOL_CYCLES);
            end else begin
              state <= D_EXTEND;
            end
          end
        end
        D_EXTEND: state <= D_EXTEND_WRITE;
        D_EXTEND_WRITE: begin
          depth <= depth + CHAIN_W'(1'b1);
          state <= chosen_free ? D_MOVES : D_PROBE_HASH;
        end
        D_MOVES: begin
          // a chain cut short by a deleted record is not tried again at once
          if (moves_done && moves_placed) begin
            state <= D_IDLE;
          end else if (moves_done) begin
            state <= D_COOL;
            cool  <= COOL_W'(COOL_CYCLES);
          end
        end
        D_COOL: begin
          cool <= cool - COOL_W'(1'b1);
          if (cool == COOL_W'(1'b1)) begin
            state <= D_IDLE;
          end
        end
        default:  state <= D_IDLE;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (state == D_HASH) begin
      hash_wait <= (hash_wait == 2'd2) ? hash_wait : hash_wait + 2'd1;
    end else begin
      hash_wait <= '0;
    end

    if (state == D_IDLE) begin
      slot      <= next_pick;
      mover_key <= peek_key;
    end

    if (state == D_HASH) begin
      bucket1   <= hash_bucket1;
      bucket2   <= hash_bucket2;
      mover_set <= hash_set;
      got       <= '0;
      free1     <= '0;
      free2     <= '0;
    end

    if (state == D_DECIDE) begin
      path_bucket[0] <= free_bucket;
      path_way[0]    <= free_way;
      probe_count    <= PROBE_W'(unsigned'(PROBES - 1));
      probe_step     <= '0;
    end

    // keys are read one a cycle and their other buckets captured three cycles later
    if (state == D_PROBE_HASH) begin
      probe_step <= probe_step + (PROBE_W + 2)'(1'b1);
      if (probe_step >= (PROBE_W + 2)'(unsigned'(HASH_DELAY))) begin
        probe_bucket[probe_capture] <= capture_other;
        probe_set[probe_capture]    <= hash_set;
      end
    end

    if (state == D_PROBE_LOCK) begin
      for (int j = 0; j < PROBES; j++) begin
        probe_free[j] <= '0;
      end
    end
    if (state == D_PROBE_COLLECT) begin
      chosen      <= (probe_spare != '0) ? spare_pick : any_pick;
      chosen_free <= probe_spare != '0;
    end

    // the chosen probe joins the path and the other probes are released
    if (state == D_EXTEND_WRITE) begin
      path_bucket[depth]                <= victim_of(chosen);
      path_way[depth]                   <= chosen[WAY_W-1:0];
      path_set[PATH_W'(depth)]          <= probe_set[chosen];
      path_bucket[depth+CHAIN_W'(1'b1)] <= probe_bucket[chosen];
      path_way[depth+CHAIN_W'(1'b1)]    <= first_way(probe_free[chosen]);
      probe_count                       <= PROBE_W'(unsigned'(BUCKET_WAYS - 1));
      probe_step                        <= '0;
      group                             <= chosen;
    end

    // bucket beats
    if (rsp_valid && rsp_mine) begin
      if (rsp_tag == TAG_FIRST) begin
        free1[rsp_way] <= !rsp_record.fields.valid;
      end
      if (rsp_tag == TAG_SECOND) begin
        free2[rsp_way] <= !rsp_record.fields.valid;
      end
      if (rsp_last && (rsp_tag == TAG_FIRST || rsp_tag == TAG_SECOND)) begin
        got[rsp_tag==TAG_SECOND] <= 1'b1;
      end
      if (rsp_is_probe) begin
        probe_free[rsp_probe][rsp_way] <= !rsp_record.fields.valid;
      end
    end
  end

  // probe locks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_locked  <= '0;
      probe_pending <= '0;
      probe_got     <= '0;
    end else begin
      if (state == D_PROBE_LOCK && !resolver_deciding) begin
        probe_locked  <= probe_open;
        probe_pending <= probe_open;
        probe_got     <= '0;
      end
      if (state == D_PROBE_READ && probe_pending != '0 && rd_ready) begin
        probe_pending[probe_issue] <= 1'b0;
      end
      if (rsp_valid && rsp_mine && rsp_is_probe && rsp_last) begin
        probe_got[rsp_probe] <= 1'b1;
      end
      // the chosen probe stays locked as a path bucket
      if (state == D_EXTEND_WRITE || state == D_COOL) begin
        probe_locked <= '0;
      end
    end
  end

  // victim choices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LFSR_SEED;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[14] ^ lfsr[12] ^ lfsr[3]};
    end
  end

endmodule
