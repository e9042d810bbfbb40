module cro_flow_slots
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mem_addr_t                      base,
    // misses from the cache
    input  logic                           intake,
    output logic                           intake_found,
    input  logic         [     MISS_W-1:0] miss_entry,
    input  flow_key_t                      miss_key,
    input  bucket_t                        miss_bucket1,
    input  bucket_t                        miss_bucket2,
    input  logic                           miss_may_create,
    // bucket reservations
    input  logic         [      LOCKS-1:0] lock_valid,
    input  bucket_t      [      LOCKS-1:0] lock_bucket,
    input  logic         [     PROBES-1:0] take_valid,
    input  bucket_t      [     PROBES-1:0] take_bucket,
    input  logic                           claim_valid,
    input  bucket_t                        claim_bucket,
    input  logic                           claim_take,
    input  bucket_t                        claim_target,
    // bucket reads
    input  logic                           rd_take,
    output logic                           rd_found,
    output mem_addr_t                      rd_addr,
    output mem_tag_t                       rd_tag,
    input  logic                           rsp_valid,
    input  logic                           rsp_disp,
    input  logic         [   LOOKUP_W-1:0] rsp_slot,
    input  logic                           rsp_second,
    input  logic         [      WAY_W-1:0] rsp_way,
    input  logic                           rsp_last,
    input  flow_record_t                   rsp_record,
    // resolver
    output logic                           pick_found,
    output logic         [   LOOKUP_W-1:0] pick_slot,
    input  logic         [   LOOKUP_W-1:0] resolve_slot,
    input  logic                           resolve_read,
    input  logic                           resolve_restart,
    input  logic                           resolve_done,
    output logic                           held,
    output logic         [     MISS_W-1:0] slot_entry,
    output flow_key_t                      slot_key,
    output bucket_t                        slot_bucket1,
    output bucket_t                        slot_bucket2,
    output logic                           slot_create,
    output logic                           slot_stale,
    output logic                           slot_found,
    output flow_record_t                   slot_record,
    output home_t                          slot_home,
    output logic         [BUCKET_WAYS-1:0] slot_free1,
    output logic         [BUCKET_WAYS-1:0] slot_free2
);

  typedef enum logic [1:0] {
    L_FREE,
    L_WAIT,
    L_READ
  } lookup_state_e;

  typedef struct packed {
    home_t        home;
    flow_record_t record;
  } found_t;

  lookup_state_e                   lookup_state    [LOOKUPS];
  logic          [     MISS_W-1:0] lookup_entry    [LOOKUPS];
  flow_key_t                       lookup_key      [LOOKUPS];
  bucket_t                         lookup_bucket1  [LOOKUPS];
  bucket_t                         lookup_bucket2  [LOOKUPS];
  logic                            lookup_create   [LOOKUPS];
  logic          [    LOOKUPS-1:0] lookup_stale;
  logic          [    LOOKUPS-1:0] lookup_issued;
  logic          [    LOOKUPS-1:0] lookup_held;
  logic          [            1:0] lookup_got      [LOOKUPS];
  logic                            lookup_found    [LOOKUPS];
  logic          [BUCKET_WAYS-1:0] lookup_free1    [LOOKUPS];
  logic          [BUCKET_WAYS-1:0] lookup_free2    [LOOKUPS];
  logic          [   LOOKUP_W-1:0] intake_slot;
  logic                            lookup_rd_found;
  logic          [   LOOKUP_W-1:0] lookup_rd_slot;
  logic          [    LOOKUPS-1:0] issuing;
  logic          [    LOOKUPS-1:0] read1;
  logic          [    LOOKUPS-1:0] read2;
  logic          [    LOOKUPS-1:0] locked_now;
  logic          [    LOOKUPS-1:0] claimed_now;
  logic                            found_write;
  found_t                          found_data;
  found_t                          found_read;

  function automatic logic locked(bucket_t bucket, logic [LOCKS-1:0] lock,
                                  bucket_t [LOCKS-1:0] lock_at);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < LOCKS; k++) begin
      hit = hit || (lock[k] && bucket == lock_at[k]);
    end
    return hit;
  endfunction

  // a lock taken this cycle is seen by every lookup of its buckets
  function automatic logic taken(bucket_t bucket, logic [PROBES-1:0] take,
                                 bucket_t [PROBES-1:0] take_at);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < PROBES; k++) begin
      hit = hit || (take[k] && bucket == take_at[k]);
    end
    return hit;
  endfunction

  // free slot for a miss, complete slot for the resolver
  always_comb begin
    intake_found = 1'b0;
    intake_slot  = '0;
    pick_found   = 1'b0;
    pick_slot    = '0;
    for (int l = LOOKUPS - 1; l >= 0; l--) begin
      if (lookup_state[l] == L_FREE) begin
        intake_found = 1'b1;
        intake_slot  = LOOKUP_W'(unsigned'(l));
      end
      if (lookup_state[l] == L_READ && lookup_got[l] == 2'b11) begin
        pick_found = 1'b1;
        pick_slot  = LOOKUP_W'(unsigned'(l));
      end
    end
  end

  // read issue for lookups whose buckets are free
  always_comb begin
    lookup_rd_found = 1'b0;
    lookup_rd_slot  = '0;
    for (int l = LOOKUPS - 1; l >= 0; l--) begin
      if (lookup_state[l] == L_WAIT && !locked(
              lookup_bucket1[l], lock_valid, lock_bucket
          ) && !locked(
              lookup_bucket2[l], lock_valid, lock_bucket
          ) && !(claim_valid && (lookup_bucket1[l] == claim_bucket ||
                                 lookup_bucket2[l] == claim_bucket)) && !taken(
              lookup_bucket1[l], take_valid, take_bucket
          ) && !taken(
              lookup_bucket2[l], take_valid, take_bucket
          )) begin
        lookup_rd_found = 1'b1;
        lookup_rd_slot  = LOOKUP_W'(unsigned'(l));
      end
    end
  end

  assign rd_found = lookup_rd_found;

  assign rd_addr = record_addr(
      base,
      lookup_issued[lookup_rd_slot] ? lookup_bucket2[lookup_rd_slot] :
                                      lookup_bucket1[lookup_rd_slot],
      '0
  );
  assign rd_tag = mem_tag_t'({lookup_rd_slot, lookup_issued[lookup_rd_slot]});

  // a slot has read bucket 1 from its first read on, bucket 2 from its second
  always_comb begin
    for (int l = 0; l < LOOKUPS; l++) begin
      issuing[l] = rd_take && lookup_rd_slot == LOOKUP_W'(unsigned'(l));
      read1[l] = lookup_state[l] == L_READ ||
          (lookup_state[l] == L_WAIT && (lookup_issued[l] || issuing[l]));
      read2[l] = lookup_state[l] == L_READ ||
          (lookup_state[l] == L_WAIT && lookup_issued[l] && issuing[l]);
      locked_now[l] = (read1[l] && taken(lookup_bucket1[l], take_valid, take_bucket)) ||
          (read2[l] && taken(lookup_bucket2[l], take_valid, take_bucket));
      claimed_now[l] = claim_take && LOOKUP_W'(unsigned'(l)) != resolve_slot &&
          ((read1[l] && lookup_bucket1[l] == claim_target) ||
           (read2[l] && lookup_bucket2[l] == claim_target));
    end
  end

  // A slot made stale by a lock stays held until it is resolved, and the displacement engine
  // starts no new attempt meanwhile. Its restarted round then meets no lock.
  assign held = lookup_held != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LOOKUPS; l++) begin
        lookup_state[l] <= L_FREE;
      end
      lookup_stale  <= '0;
      lookup_issued <= '0;
      lookup_held   <= '0;
    end else begin
      for (int l = 0; l < LOOKUPS; l++) begin
        if (locked_now[l] || claimed_now[l]) begin
          lookup_stale[l] <= 1'b1;
        end
        if (locked_now[l]) begin
          lookup_held[l] <= 1'b1;
        end
      end
      if (intake) begin
        lookup_state[intake_slot]  <= L_WAIT;
        lookup_stale[intake_slot]  <= 1'b0;
        lookup_issued[intake_slot] <= 1'b0;
        lookup_held[intake_slot]   <= 1'b0;
      end
      if (rd_take) begin
        lookup_issued[lookup_rd_slot] <= !lookup_issued[lookup_rd_slot];
        if (lookup_issued[lookup_rd_slot]) begin
          lookup_state[lookup_rd_slot] <= L_READ;
        end
      end
      if (resolve_restart) begin
        lookup_state[resolve_slot]  <= L_WAIT;
        lookup_stale[resolve_slot]  <= 1'b0;
        lookup_issued[resolve_slot] <= 1'b0;
      end else if (resolve_done) begin
        lookup_state[resolve_slot] <= L_FREE;
        lookup_held[resolve_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake) begin
      lookup_entry[intake_slot]   <= miss_entry;
      lookup_key[intake_slot]     <= miss_key;
      lookup_bucket1[intake_slot] <= miss_bucket1;
      lookup_bucket2[intake_slot] <= miss_bucket2;
      lookup_create[intake_slot]  <= miss_may_create;
    end
    for (int l = 0; l < LOOKUPS; l++) begin
      if ((intake && intake_slot == LOOKUP_W'(unsigned'(l))) ||
          (resolve_restart && resolve_slot == LOOKUP_W'(unsigned'(l)))) begin
        lookup_got[l]   <= '0;
        lookup_found[l] <= 1'b0;
        lookup_free1[l] <= '0;
        lookup_free2[l] <= '0;
      end
    end

    // beats of a bucket, the way is the beat number
    if (rsp_valid && !rsp_disp) begin
      if (found_write) begin
        lookup_found[rsp_slot] <= 1'b1;
      end
      if (rsp_second) begin
        lookup_free2[rsp_slot][rsp_way] <= !rsp_record.fields.valid;
      end else begin
        lookup_free1[rsp_slot][rsp_way] <= !rsp_record.fields.valid;
      end
      if (rsp_last) begin
        lookup_got[rsp_slot][rsp_second] <= 1'b1;
      end
    end
  end

  // found records wait in a RAM and are read while the resolver searches the stash
  assign found_write = rsp_valid && !rsp_disp && rsp_record.fields.valid &&
      rsp_record.fields.key == lookup_key[rsp_slot];

  always_comb begin
    found_data.record = rsp_record;
    found_data.home = '0;
    found_data.home.bucket = rsp_second ? lookup_bucket2[rsp_slot] : lookup_bucket1[rsp_slot];
    found_data.home.way = rsp_way;
  end

  cro_ram_1r1w #(
      .WIDTH($bits(found_t)),
      .DEPTH(LOOKUPS)
  ) u_found (
      .clk  (clk),
      .we   (found_write),
      .waddr(rsp_slot),
      .wdata(found_data),
      .re   (resolve_read),
      .raddr(resolve_slot),
      .rdata(found_read)
  );

  assign slot_entry   = lookup_entry[resolve_slot];
  assign slot_key     = lookup_key[resolve_slot];
  assign slot_bucket1 = lookup_bucket1[resolve_slot];
  assign slot_bucket2 = lookup_bucket2[resolve_slot];
  assign slot_create  = lookup_create[resolve_slot];
  assign slot_stale   = lookup_stale[resolve_slot];
  assign slot_found   = lookup_found[resolve_slot];
  assign slot_record  = found_read.record;
  assign slot_home    = found_read.home;
  assign slot_free1   = lookup_free1[resolve_slot];
  assign slot_free2   = lookup_free2[resolve_slot];

endmodule
