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
    output logic         [              2:0] lock_valid,
    output bucket_t      [              2:0] lock_bucket,
    output logic                             lock_taken,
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
  localparam mem_tag_t TAG_OTHER = 8'h82;
  localparam mem_tag_t TAG_VICTIM = 8'h83;
  localparam int CANDIDATES = 2 * BUCKET_WAYS;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);
  localparam int COOL_CYCLES = 256;
  localparam int COOL_W = $clog2(COOL_CYCLES + 1);

  typedef enum logic [4:0] {
    D_IDLE,
    D_HASH,
    D_LOCK,
    D_READ_FIRST,
    D_READ_SECOND,
    D_COLLECT,
    D_DECIDE,
    D_VICTIM_HASH,
    D_OTHER_LOCK,
    D_OTHER_READ,
    D_OTHER_COLLECT,
    D_VICTIM_REHOME,
    D_VICTIM_ACK,
    D_VICTIM_READ,
    D_VICTIM_WAIT,
    D_MOVER_REHOME,
    D_MOVER_ACK,
    D_MOVER_READ,
    D_MOVER_DATA,
    D_WRITE_VICTIM,
    D_WRITE_MOVER,
    D_STASH_FREE,
    D_UNPIN_MOVER,
    D_UNPIN_VICTIM,
    D_COOL
  } state_e;

  state_e                         state;
  logic         [    STASH_W-1:0] pick;
  logic         [            1:0] hash_wait;
  flow_key_t                      hash_key;
  bucket_t                        hash_bucket1;
  bucket_t                        hash_bucket2;
  fcache_set_t                    hash_set;

  // mover
  logic         [    STASH_W-1:0] slot;
  flow_key_t                      mover_key;
  bucket_t                        bucket1;
  bucket_t                        bucket2;
  fcache_set_t                    mover_set;
  logic                           mover_alive;
  logic                           mover_cached;
  flow_record_t                   mover_record;

  // both buckets, then the victim's other bucket
  logic         [            1:0] got;
  logic         [BUCKET_WAYS-1:0] free1;
  logic         [BUCKET_WAYS-1:0] free2;
  logic         [BUCKET_WAYS-1:0] free_other;
  logic                           got_other;
  flow_key_t                      keys           [CANDIDATES];
  logic         [CANDIDATE_W-1:0] candidate;
  logic         [CANDIDATE_W-1:0] tried;
  logic         [CANDIDATE_W-1:0] turn;
  bucket_t                        other_bucket;
  logic         [      WAY_W-1:0] other_way;
  flow_key_t                      victim_key;
  fcache_set_t                    victim_set;
  logic                           has_victim;
  logic                           victim_cached;
  flow_record_t                   victim_record;

  // target slot of the mover
  bucket_t                        target_bucket;
  logic         [      WAY_W-1:0] target_way;
  logic         [     COOL_W-1:0] cool;

  logic                           free_any;
  bucket_t                        free_bucket;
  logic         [      WAY_W-1:0] free_way;
  logic                           other_free;
  logic         [      WAY_W-1:0] other_free_way;
  logic         [    STASH_W-1:0] next_pick;
  logic                           pick_found;
  bucket_t                        victim_bucket;
  bucket_t                        victim_other;
  logic                           other_blocked;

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

  always_comb begin
    free_any    = 1'b0;
    free_bucket = bucket1;
    free_way    = '0;
    for (int w = BUCKET_WAYS - 1; w >= 0; w--) begin
      if (free2[w]) begin
        free_any    = 1'b1;
        free_bucket = bucket2;
        free_way    = WAY_W'(unsigned'(w));
      end
    end
    for (int w = BUCKET_WAYS - 1; w >= 0; w--) begin
      if (free1[w]) begin
        free_any    = 1'b1;
        free_bucket = bucket1;
        free_way    = WAY_W'(unsigned'(w));
      end
    end
    other_free     = 1'b0;
    other_free_way = '0;
    for (int w = BUCKET_WAYS - 1; w >= 0; w--) begin
      if (free_other[w]) begin
        other_free     = 1'b1;
        other_free_way = WAY_W'(unsigned'(w));
      end
    end
  end

  // the victim moves to its other candidate bucket
  assign victim_bucket = candidate[CANDIDATE_W-1] ? bucket2 : bucket1;
  assign victim_other = (hash_bucket1 == victim_bucket) ? hash_bucket2 : hash_bucket1;
  assign other_blocked = victim_other == bucket1 || victim_other == bucket2 ||
      (claim_valid && claim_bucket == victim_other) || resolver_deciding;

  cro_flow_hash u_hash (
      .clk    (clk),
      .advance(1'b1),
      .cfg    (cfg),
      .key    (hash_key),
      .bucket1(hash_bucket1),
      .bucket2(hash_bucket2),
      .set    (hash_set)
  );

  assign hash_key = (state == D_IDLE || state == D_HASH) ? mover_key : keys[candidate];
  assign peek_slot = next_pick;

  // locks
  assign lock_valid[0] = !(state inside {D_IDLE, D_HASH, D_LOCK, D_COOL});
  assign lock_valid[1] = lock_valid[0];
  assign lock_valid[2] = state inside {D_OTHER_READ, D_OTHER_COLLECT, D_VICTIM_REHOME,
      D_VICTIM_ACK, D_VICTIM_READ, D_VICTIM_WAIT, D_MOVER_REHOME, D_MOVER_ACK, D_MOVER_READ,
      D_MOVER_DATA, D_WRITE_VICTIM, D_WRITE_MOVER, D_STASH_FREE, D_UNPIN_MOVER,
      D_UNPIN_VICTIM} && has_victim;
  assign lock_bucket[0] = bucket1;
  assign lock_bucket[1] = bucket2;
  assign lock_bucket[2] = other_bucket;
  assign lock_taken = ((state == D_LOCK) && !resolver_deciding &&
      !(claim_valid && (claim_bucket == bucket1 || claim_bucket == bucket2))) ||
      ((state == D_OTHER_LOCK) && hash_wait == 2'd2 && !other_blocked);
  assign from_valid = !(state inside {D_IDLE, D_HASH, D_COOL});
  assign from_slot = slot;

  // reads
  assign rd_valid = state inside {D_READ_FIRST, D_READ_SECOND, D_OTHER_READ, D_VICTIM_READ};
  always_comb begin
    rd_addr  = record_addr(cfg.base_flow_table, bucket1, '0);
    rd_beats = mem_beats_t'(BUCKET_WAYS - 1);
    rd_tag   = TAG_FIRST;
    if (state == D_READ_SECOND) begin
      rd_addr = record_addr(cfg.base_flow_table, bucket2, '0);
      rd_tag  = TAG_SECOND;
    end else if (state == D_OTHER_READ) begin
      rd_addr = record_addr(cfg.base_flow_table, other_bucket, '0);
      rd_tag  = TAG_OTHER;
    end else if (state == D_VICTIM_READ) begin
      rd_addr  = record_addr(cfg.base_flow_table, target_bucket, target_way);
      rd_beats = '0;
      rd_tag   = TAG_VICTIM;
    end
  end

  // rehomes, the victim's first
  assign rehome_valid = state inside {D_VICTIM_REHOME, D_MOVER_REHOME};
  always_comb begin
    rehome_from = '0;
    rehome_to   = '0;
    if (state == D_VICTIM_REHOME) begin
      rehome_key         = victim_key;
      rehome_set         = victim_set;
      rehome_from.bucket = target_bucket;
      rehome_from.way    = target_way;
      rehome_to.bucket   = other_bucket;
      rehome_to.way      = other_way;
    end else begin
      rehome_key             = mover_key;
      rehome_set             = mover_set;
      rehome_from.in_stash   = 1'b1;
      rehome_from.stash_slot = slot;
      rehome_to.bucket       = target_bucket;
      rehome_to.way          = target_way;
    end
  end

  assign stash_read = state == D_MOVER_READ;
  assign stash_read_slot = slot;
  assign stash_free = state == D_STASH_FREE && mover_alive;
  assign stash_free_slot = slot;

  // writes: the victim to its new slot, then the mover or an empty record to the old one
  assign wr_valid = (state == D_WRITE_VICTIM) || (state == D_WRITE_MOVER &&
      (mover_alive || has_victim));
  always_comb begin
    if (state == D_WRITE_VICTIM) begin
      wr_addr = record_addr(cfg.base_flow_table, other_bucket, other_way);
      wr_data = victim_record;
    end else begin
      wr_addr = record_addr(cfg.base_flow_table, target_bucket, target_way);
      wr_data = mover_alive ? mover_record : '0;
    end
  end

  assign unpin_valid = (state == D_UNPIN_MOVER && mover_cached) ||
      (state == D_UNPIN_VICTIM && victim_cached);
  assign unpin_key = (state == D_UNPIN_MOVER) ? mover_key : victim_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= D_IDLE;
      pick  <= '0;
      cool  <= '0;
    end else begin
      case (state)
        D_IDLE: begin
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
          if (lock_taken) begin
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
          state <= free_any ? D_MOVER_REHOME : D_VICTIM_HASH;
        end
        D_VICTIM_HASH: state <= D_OTHER_LOCK;
        D_OTHER_LOCK: begin
          // a victim whose other bucket is busy is passed over
          if (hash_wait == 2'd2) begin
            if (lock_taken) begin
              state <= D_OTHER_READ;
            end else if (tried == CANDIDATE_W'(unsigned'(CANDIDATES - 1))) begin
              state <= D_COOL;
              cool  <= COOL_W'(COOL_CYCLES);
            end else begin
              state <= D_VICTIM_HASH;
            end
          end
        end
        D_OTHER_READ: begin
          if (rd_ready) begin
            state <= D_OTHER_COLLECT;
          end
        end
        D_OTHER_COLLECT: begin
          if (got_other) begin
            if (other_free) begin
              state <= D_VICTIM_REHOME;
            end else if (tried == CANDIDATE_W'(unsigned'(CANDIDATES - 1))) begin
              state <= D_COOL;
              cool  <= COOL_W'(COOL_CYCLES);
            end else begin
              state <= D_VICTIM_HASH;
            end
          end
        end
        D_VICTIM_REHOME: begin
          if (rehome_ready) begin
            state <= D_VICTIM_ACK;
          end
        end
        D_VICTIM_ACK: begin
          if (ack_valid) begin
            if (!ack_cached) begin
              state <= D_VICTIM_READ;
            end else if (ack_record.fields.valid) begin
              state <= D_MOVER_REHOME;
            end else begin
              // a deleted victim ends the attempt with nothing changed
              state <= D_COOL;
              cool  <= COOL_W'(COOL_CYCLES);
            end
          end
        end
        D_VICTIM_READ: begin
          if (rd_ready) begin
            state <= D_VICTIM_WAIT;
          end
        end
        D_VICTIM_WAIT: begin
          if (rsp_valid && rsp_mine && rsp_tag == TAG_VICTIM) begin
            state <= D_MOVER_REHOME;
          end
        end
        D_MOVER_REHOME: begin
          if (rehome_ready) begin
            state <= D_MOVER_ACK;
          end
        end
        D_MOVER_ACK: begin
          if (ack_valid) begin
            state <= ack_cached ? D_WRITE_VICTIM : D_MOVER_READ;
          end
        end
        D_MOVER_READ: state <= D_MOVER_DATA;
        D_MOVER_DATA: state <= D_WRITE_VICTIM;
        D_WRITE_VICTIM: begin
          if (!has_victim || wr_ready) begin
            state <= D_WRITE_MOVER;
          end
        end
        D_WRITE_MOVER: begin
          if (!wr_valid || wr_ready) begin
            state <= D_STASH_FREE;
          end
        end
        D_STASH_FREE: state <= D_UNPIN_MOVER;
        D_UNPIN_MOVER: state <= D_UNPIN_VICTIM;
        D_UNPIN_VICTIM: state <= D_IDLE;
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
    if (state == D_HASH || state == D_OTHER_LOCK) begin
      hash_wait <= (hash_wait == 2'd2) ? hash_wait : hash_wait + 2'd1;
    end else begin
      hash_wait <= '0;
    end

    if (state == D_IDLE) begin
      slot          <= next_pick;
      mover_key     <= peek_key;
      has_victim    <= 1'b0;
      victim_cached <= 1'b0;
      mover_cached  <= 1'b0;
      tried         <= '0;
      candidate     <= turn;
    end else if (state == D_HASH) begin
      bucket1   <= hash_bucket1;
      bucket2   <= hash_bucket2;
      mover_set <= hash_set;
      got       <= '0;
      free1     <= '0;
      free2     <= '0;
    end else if (state == D_DECIDE) begin
      target_bucket <= free_bucket;
      target_way    <= free_way;
    end else if (state == D_OTHER_LOCK) begin
      victim_set    <= hash_set;
      other_bucket  <= victim_other;
      target_bucket <= victim_bucket;
      target_way    <= WAY_W'(candidate);
      victim_key    <= keys[candidate];
      got_other     <= 1'b0;
      free_other    <= '0;
      if (hash_wait == 2'd2 && !lock_taken) begin
        candidate <= candidate + CANDIDATE_W'(1'b1);
        tried     <= tried + CANDIDATE_W'(1'b1);
      end
    end else if (state == D_OTHER_COLLECT) begin
      if (got_other) begin
        other_way <= other_free_way;
        if (other_free) begin
          has_victim <= 1'b1;
        end else begin
          candidate <= candidate + CANDIDATE_W'(1'b1);
          tried     <= tried + CANDIDATE_W'(1'b1);
        end
      end
    end else if (state == D_VICTIM_ACK) begin
      if (ack_valid && ack_cached) begin
        victim_cached <= 1'b1;
        victim_record <= ack_record;
      end
    end else if (state == D_VICTIM_WAIT) begin
      // a victim deleted meanwhile leaves its slot free
      if (rsp_valid && rsp_mine && rsp_tag == TAG_VICTIM) begin
        has_victim    <= rsp_record.fields.valid && rsp_record.fields.key == victim_key;
        victim_record <= rsp_record;
      end
    end else if (state == D_MOVER_ACK) begin
      if (ack_valid && ack_cached) begin
        mover_cached <= ack_record.fields.valid;
        mover_alive  <= ack_record.fields.valid;
        mover_record <= ack_record;
      end
    end else if (state == D_MOVER_DATA) begin
      mover_alive  <= stash_read_record.fields.valid && stash_read_record.fields.key == mover_key;
      mover_record <= stash_read_record;
    end

    // bucket beats
    if (rsp_valid && rsp_mine) begin
      if (rsp_tag == TAG_FIRST) begin
        free1[rsp_way] <= !rsp_record.fields.valid;
        keys[{1'b0, rsp_way}] <= rsp_record.fields.key;
      end
      if (rsp_tag == TAG_SECOND) begin
        free2[rsp_way] <= !rsp_record.fields.valid;
        keys[{1'b1, rsp_way}] <= rsp_record.fields.key;
      end
      if (rsp_last && (rsp_tag == TAG_FIRST || rsp_tag == TAG_SECOND)) begin
        got[rsp_tag==TAG_SECOND] <= 1'b1;
      end
      if (rsp_tag == TAG_OTHER) begin
        free_other[rsp_way] <= !rsp_record.fields.valid;
        got_other <= rsp_last;
      end
    end
  end

  // the first victim tried moves on with every attempt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (state == D_DECIDE) begin
      turn <= turn + CANDIDATE_W'(1'b1);
    end
  end

endmodule
