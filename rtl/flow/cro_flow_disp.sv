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
  localparam mem_tag_t TAG_VICTIM = 8'h83;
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
    D_MOVE_KEY,
    D_REHOME,
    D_ACK,
    D_REREAD,
    D_REREAD_WAIT,
    D_STASH_READ,
    D_STASH_DATA,
    D_WRITE,
    D_CLEAR,
    D_STASH_FREE,
    D_UNPIN_KEY,
    D_UNPIN,
    D_COOL
  } state_e;

  state_e                         state;
  logic         [    STASH_W-1:0] pick;
  logic         [            1:0] hash_wait;
  flow_key_t                      hash_key;
  bucket_t                        hash_bucket1;
  bucket_t                        hash_bucket2;
  fcache_set_t                    hash_set;
  logic         [           15:0] lfsr;
  logic         [     COOL_W-1:0] cool;

  // mover
  logic         [    STASH_W-1:0] slot;
  flow_key_t                      mover_key;
  bucket_t                        bucket1;
  bucket_t                        bucket2;
  fcache_set_t                    mover_set;
  logic         [            1:0] got;
  logic         [BUCKET_WAYS-1:0] free1;
  logic         [BUCKET_WAYS-1:0] free2;

  // path: victim k sits in slot k and moves to slot k + 1, the mover goes to slot 0
  bucket_t                        path_bucket    [CHAIN_MAX+1];
  logic         [      WAY_W-1:0] path_way       [CHAIN_MAX+1];
  fcache_set_t                    path_set       [  CHAIN_MAX];
  logic         [    CHAIN_W-1:0] depth;
  logic         [    CHAIN_W-1:0] into;
  logic         [    CHAIN_MAX:0] pinned;
  logic                           placed;

  // probes: the other bucket of every candidate victim is read at once
  logic         [    PROBE_W-1:0] probe_count;
  logic         [    PROBE_W+1:0] probe_step;
  logic         [    PROBE_W-1:0] group;
  bucket_t                        probe_bucket   [     PROBES];
  fcache_set_t                    probe_set      [     PROBES];
  logic         [BUCKET_WAYS-1:0] probe_free     [     PROBES];
  logic         [     PROBES-1:0] probe_locked;
  logic         [     PROBES-1:0] probe_pending;
  logic         [     PROBES-1:0] probe_got;
  logic         [     PROBES-1:0] probe_open;
  logic         [     PROBES-1:0] probe_spare;
  logic         [    PROBE_W-1:0] probe_issue;
  logic         [    PROBE_W-1:0] probe_capture;
  logic         [    PROBE_W-1:0] spare_pick;
  logic         [    PROBE_W-1:0] any_pick;
  logic         [    PROBE_W-1:0] chosen;
  logic                           chosen_free;
  logic         [    PROBE_W-1:0] rsp_probe;
  logic                           rsp_is_probe;
  bucket_t                        victim_bucket;
  bucket_t                        capture_other;

  // keys of the buckets read, two banks used by turns, and of the victims on the path
  logic         [ KEY_ADDR_W-1:0] key_read_addr;
  logic         [ KEY_ADDR_W-1:0] key_write_addr;
  logic                           key_write;
  flow_key_t                      candidate_key;
  flow_key_t                      path_key;
  logic                           path_key_write;
  logic                           path_key_read;
  logic         [     PATH_W-1:0] path_key_index;

  // current move
  flow_key_t                      move_key;
  flow_record_t                   move_record;
  logic                           move_found;
  logic                           vacated;

  logic                           free_any;
  bucket_t                        free_bucket;
  logic         [      WAY_W-1:0] free_way;
  logic         [    STASH_W-1:0] next_pick;
  logic                           pick_found;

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

  assign path_key_write = state == D_EXTEND_WRITE;
  assign path_key_read  = state == D_MOVE_KEY || state == D_UNPIN_KEY;
  assign path_key_index = PATH_W'(into - CHAIN_W'(1'b1));

  cro_ram_1r1w #(
      .WIDTH(FLOW_KEY_W),
      .DEPTH(CHAIN_MAX)
  ) u_path_keys (
      .clk  (clk),
      .we   (path_key_write),
      .waddr(PATH_W'(depth)),
      .wdata(candidate_key),
      .re   (path_key_read),
      .raddr(path_key_index),
      .rdata(path_key)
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
  assign rd_valid = state inside {D_READ_FIRST, D_READ_SECOND, D_REREAD} ||
      (state == D_PROBE_READ && probe_pending != '0);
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
    end else if (state == D_REREAD) begin
      rd_addr  = record_addr(cfg.base_flow_table, path_bucket[into-1], path_way[into-1]);
      rd_beats = '0;
      rd_tag   = TAG_VICTIM;
    end
  end

  // rehome of the record that moves into slot into
  assign move_key = (into == '0) ? mover_key : path_key;
  assign rehome_valid = state == D_REHOME;
  assign rehome_key = move_key;
  always_comb begin
    rehome_from = '0;
    rehome_to   = '0;
    rehome_set  = mover_set;
    if (into == '0) begin
      rehome_from.in_stash   = 1'b1;
      rehome_from.stash_slot = slot;
    end else begin
      rehome_from.bucket = path_bucket[into-1];
      rehome_from.way    = path_way[into-1];
      rehome_set         = path_set[into-1];
    end
    rehome_to.bucket = path_bucket[into];
    rehome_to.way    = path_way[into];
  end

  assign stash_read = state == D_STASH_READ;
  assign stash_read_slot = slot;
  assign stash_free = state == D_STASH_FREE;
  assign stash_free_slot = slot;

  // a record that is gone leaves the slot the previous move vacated to be cleared
  assign vacated = into < depth;

  assign wr_valid = state == D_WRITE || state == D_CLEAR;
  assign wr_addr = record_addr(cfg.base_flow_table, path_bucket[into], path_way[into]);
  assign wr_data = (state == D_WRITE) ? move_record : '0;

  assign unpin_valid = state == D_UNPIN && pinned[into];
  assign unpin_key = (into == '0) ? mover_key : path_key;

  always_comb begin
    move_found = 1'b0;
    if (state == D_REREAD_WAIT) begin
      move_found = rsp_record.fields.valid && rsp_record.fields.key == move_key;
    end else if (state == D_STASH_DATA) begin
      move_found = stash_read_record.fields.valid && stash_read_record.fields.key == move_key;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= D_IDLE;
      pick  <= '0;
      cool  <= '0;
      depth <= '0;
      into  <= '0;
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
        D_DECIDE: begin
          into  <= '0;
          state <= free_any ? D_MOVE_KEY : D_PROBE_HASH;
        end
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
          if (chosen_free) begin
            into  <= depth + CHAIN_W'(1'b1);
            state <= D_MOVE_KEY;
          end else begin
            state <= D_PROBE_HASH;
          end
        end
        D_MOVE_KEY: state <= D_REHOME;
        D_REHOME: begin
          if (rehome_ready) begin
            state <= D_ACK;
          end
        end
        D_ACK: begin
          if (ack_valid) begin
            if (ack_cached) begin
              state <= ack_record.fields.valid ? D_WRITE : (vacated ? D_CLEAR : D_UNPIN_KEY);
              if (!ack_record.fields.valid && !vacated) begin
                into <= '0;
              end
            end else begin
              state <= (into == '0) ? D_STASH_READ : D_REREAD;
            end
          end
        end
        D_REREAD: begin
          if (rd_ready) begin
            state <= D_REREAD_WAIT;
          end
        end
        D_REREAD_WAIT: begin
          if (rsp_valid && rsp_mine && rsp_tag == TAG_VICTIM) begin
            state <= move_found ? D_WRITE : (vacated ? D_CLEAR : D_UNPIN_KEY);
            if (!move_found && !vacated) begin
              into <= '0;
            end
          end
        end
        D_STASH_READ: state <= D_STASH_DATA;
        D_STASH_DATA: begin
          state <= move_found ? D_WRITE : (vacated ? D_CLEAR : D_UNPIN_KEY);
          if (!move_found && !vacated) begin
            into <= '0;
          end
        end
        D_WRITE: begin
          if (wr_ready) begin
            if (into == '0) begin
              state <= D_STASH_FREE;
            end else begin
              into  <= into - CHAIN_W'(1'b1);
              state <= D_MOVE_KEY;
            end
          end
        end
        D_CLEAR: begin
          if (wr_ready) begin
            into  <= '0;
            state <= D_UNPIN_KEY;
          end
        end
        D_STASH_FREE: state <= D_UNPIN_KEY;
        D_UNPIN_KEY: state <= D_UNPIN;
        D_UNPIN: begin
          // a chain cut short by a deleted record is not tried again at once
          if (into == depth && placed) begin
            state <= D_IDLE;
          end else if (into == depth) begin
            state <= D_COOL;
            cool  <= COOL_W'(COOL_CYCLES);
          end else begin
            into  <= into + CHAIN_W'(1'b1);
            state <= D_UNPIN_KEY;
          end
        end
        D_COOL: begin
          cool <= cool - COOL_W'(1'b1);
          if (cool == COOL_W'(1'b1)) begin
            state <= D_IDLE;
          end
        end
        default: state <= D_IDLE;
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
      pinned    <= '0;
      placed    <= 1'b0;
    end
    if (state == D_STASH_FREE) begin
      placed <= 1'b1;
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

    if (state == D_ACK && ack_valid && ack_cached) begin
      move_record  <= ack_record;
      pinned[into] <= ack_record.fields.valid;
    end
    if (state == D_REREAD_WAIT) begin
      move_record <= rsp_record;
    end
    if (state == D_STASH_DATA) begin
      move_record <= stash_read_record;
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
