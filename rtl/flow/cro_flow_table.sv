module cro_flow_table
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  cfg_t                                        cfg,
           cro_table_if.table_engine                    table_port,
    output fcache_set_t                                 rehome_set,
           cro_mem_rd_if.client                         mem_rd,
           cro_mem_wr_if.client                         mem_wr,
    // flow ids
    input  logic                                        alloc_valid,
    input  logic                                        alloc_empty,
    output logic                                        alloc_take,
    input  logic                     [HANDLE_PTR_W-1:0] alloc_id,
    output logic                                        handles_init,
    // status
    output logic                                        table_ready,
    output logic                     [       STASH_W:0] stash_used
);

  localparam int SWEEP_W = BUCKET_W + WAY_W + 1;

  typedef enum logic [2:0] {
    R_IDLE,
    R_SEARCH,
    R_DECIDE,
    R_STASH_FILL,
    R_WRITE
  } resolve_state_e;

  typedef enum logic [1:0] {
    S_RESET,
    S_RUN,
    S_DONE
  } sweep_state_e;

  // lookup slot of the resolver
  logic           [       MISS_W-1:0] slot_entry;
  flow_key_t                          slot_key;
  bucket_t                            slot_bucket1;
  bucket_t                            slot_bucket2;
  logic                               slot_create;
  logic                               slot_stale;
  logic                               slot_found;
  flow_record_t                       slot_record;
  home_t                              slot_home;
  logic           [  BUCKET_WAYS-1:0] slot_free1;
  logic           [  BUCKET_WAYS-1:0] slot_free2;

  // resolver and its claim
  resolve_state_e                     resolve_state;
  logic           [     LOOKUP_W-1:0] resolve_slot;
  logic                               claim_valid;
  bucket_t                            claim_bucket;
  logic           [        WAY_W-1:0] claim_way;
  flow_record_t                       new_record;
  logic                               search_hit;
  logic           [      STASH_W-1:0] search_slot;

  // sweep
  sweep_state_e                       sweep_state;
  logic           [      SWEEP_W-1:0] sweep_index;
  logic           [      SWEEP_W-1:0] sweep_last;

  // displacement
  logic           [        LOCKS-1:0] lock_valid;
  bucket_t        [        LOCKS-1:0] lock_bucket;
  logic           [       PROBES-1:0] take_valid;
  bucket_t        [       PROBES-1:0] take_bucket;
  logic                               from_valid;
  logic           [      STASH_W-1:0] from_slot;
  logic                               disp_rd_valid;
  mem_addr_t                          disp_rd_addr;
  mem_beats_t                         disp_rd_beats;
  mem_tag_t                           disp_rd_tag;
  logic                               disp_wr_valid;
  mem_addr_t                          disp_wr_addr;
  flow_record_t                       disp_wr_data;
  logic                               disp_stash_read;
  logic           [      STASH_W-1:0] disp_stash_read_slot;
  logic                               disp_stash_free;
  logic           [      STASH_W-1:0] disp_stash_free_slot;

  // stash
  flow_key_t                          find_key;
  logic                               find_hit;
  logic           [      STASH_W-1:0] find_slot;
  logic                               stash_free_found;
  logic           [      STASH_W-1:0] stash_free_slot;
  logic                               stash_write;
  logic           [      STASH_W-1:0] stash_write_slot;
  flow_record_t                       stash_write_record;
  logic                               stash_write_keep;
  logic                               stash_read;
  logic           [      STASH_W-1:0] stash_read_slot;
  flow_record_t                       stash_read_record;
  logic           [STASH_ENTRIES-1:0] stash_used_map;
  logic           [      STASH_W-1:0] peek_slot;
  flow_key_t                          peek_key;
  logic                               stash_wb_take;
  logic                               resolver_stash_write;

  // memory requests
  logic                               rd_valid;
  mem_addr_t                          rd_addr;
  mem_beats_t                         rd_beats;
  mem_tag_t                           rd_tag;
  logic                               rd_load;
  logic                               disp_rd_ready;
  logic                               lookup_rd_take;
  logic                               lookup_rd_found;
  mem_addr_t                          lookup_rd_addr;
  mem_tag_t                           lookup_rd_tag;
  logic                               disp_wr_ready;
  logic                               resolver_wr_ready;
  logic                               sweep_wr;
  logic           [        WAY_W-1:0] rsp_way;
  logic                               rsp_disp;
  flow_record_t                       rsp_record;
  logic           [     LOOKUP_W-1:0] rsp_slot;
  logic                               rsp_second;

  // miss intake
  logic                               intake_found;
  logic                               intake;

  // fill and pick
  logic                               pick_found;
  logic           [     LOOKUP_W-1:0] pick_slot;
  logic                               fill_valid;
  logic           [       MISS_W-1:0] fill_entry;
  lookup_e                            fill_status;
  flow_record_t                       fill_record;
  home_t                              fill_home;
  logic                               resolve_done;
  logic                               resolve_restart;
  logic                               slots_held;
  logic                               free1_any;
  logic                               free2_any;
  logic           [        WAY_W-1:0] free1_way;
  logic           [        WAY_W-1:0] free2_way;
  logic                               alloc_ok;
  logic                               claim_take;
  bucket_t                            claim_target;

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

  // clear sweep after the first enable
  assign sweep_last = (SWEEP_W'(1'b1) << (cfg.bucket_log2 + 5'd2)) - SWEEP_W'(1'b1);
  assign sweep_wr = sweep_state == S_RUN;
  assign table_ready = sweep_state == S_DONE;
  assign handles_init = (sweep_state == S_RESET) && cfg.enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_state <= S_RESET;
      sweep_index <= '0;
    end else begin
      case (sweep_state)
        S_RESET: begin
          sweep_index <= '0;
          if (cfg.enable) begin
            sweep_state <= S_RUN;
          end
        end
        S_RUN: begin
          if (mem_wr.req_ready) begin
            sweep_index <= sweep_index + SWEEP_W'(1'b1);
            if (sweep_index == sweep_last) begin
              sweep_state <= S_DONE;
            end
          end
        end
        S_DONE:  ;
        default: ;
      endcase
    end
  end

  assign table_port.miss_ready = rst_n && table_ready && intake_found;
  assign intake = table_port.miss_valid && table_port.miss_ready;

  // read issue, displacement first
  assign rd_load = !rd_valid || mem_rd.req_ready;
  assign disp_rd_ready = rd_load && disp_rd_valid;
  assign lookup_rd_take = rd_load && !disp_rd_valid && lookup_rd_found && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else if (rd_load) begin
      rd_valid <= disp_rd_valid || lookup_rd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      if (disp_rd_valid) begin
        rd_addr  <= disp_rd_addr;
        rd_beats <= disp_rd_beats;
        rd_tag   <= disp_rd_tag;
      end else if (lookup_rd_found) begin
        rd_addr  <= lookup_rd_addr;
        rd_beats <= mem_beats_t'(BUCKET_WAYS - 1);
        rd_tag   <= lookup_rd_tag;
      end
    end
  end

  assign mem_rd.req_valid = rd_valid;
  assign mem_rd.req_addr = rd_addr;
  assign mem_rd.req_beats = rd_beats;
  assign mem_rd.req_tag = rd_tag;

  // read beats: the way is the beat number, bursts arrive whole
  assign rsp_record = flow_record_t'(mem_rd.rsp_data);
  assign rsp_disp = mem_rd.rsp_tag[7];
  assign rsp_slot = LOOKUP_W'(mem_rd.rsp_tag >> 1);
  assign rsp_second = mem_rd.rsp_tag[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_way <= '0;
    end else if (mem_rd.rsp_valid) begin
      rsp_way <= mem_rd.rsp_last ? '0 : rsp_way + WAY_W'(1'b1);
    end
  end

  // resolver
  assign free1_any = slot_free1 != '0;
  assign free2_any = slot_free2 != '0;
  assign free1_way = first_way(slot_free1);
  assign free2_way = first_way(slot_free2);
  assign alloc_ok  = alloc_valid;
  assign find_key  = slot_key;

  always_comb begin
    new_record = '0;
    new_record.fields.valid = 1'b1;
    new_record.fields.key = slot_key;
    new_record.fields.flow_id = flow_id_t'(alloc_id);
  end

  // a creation in the stash needs the write port the displacement may hold
  assign resolver_stash_write = resolve_state == R_DECIDE && !slot_stale &&
      !slot_found && !search_hit && slot_create && alloc_ok &&
      !free1_any && !free2_any && stash_free_found && !disp_stash_free;

  assign resolve_restart = resolve_state == R_DECIDE && slot_stale;
  assign resolve_done = (resolve_state == R_DECIDE && !slot_stale && (
      slot_found || (!search_hit && (!slot_create ||
      (!alloc_ok && alloc_empty) ||
      (!free1_any && !free2_any && (resolver_stash_write || !stash_free_found)))))) ||
      (resolve_state == R_STASH_FILL) || (resolve_state == R_WRITE && resolver_wr_ready);

  assign claim_take = alloc_take && (free1_any || free2_any);
  assign claim_target = free1_any ? slot_bucket1 : slot_bucket2;
  assign alloc_take = resolve_state == R_DECIDE && !slot_stale &&
      !slot_found && !search_hit && slot_create && alloc_ok &&
      (free1_any || free2_any || resolver_stash_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve_state <= R_IDLE;
      claim_valid   <= 1'b0;
      fill_valid    <= 1'b0;
    end else begin
      fill_valid <= 1'b0;
      case (resolve_state)
        R_IDLE: begin
          if (pick_found) begin
            resolve_slot  <= pick_slot;
            resolve_state <= R_SEARCH;
          end
        end
        R_SEARCH: begin
          search_hit    <= find_hit;
          search_slot   <= find_slot;
          resolve_state <= R_DECIDE;
        end
        R_DECIDE: begin
          fill_entry  <= slot_entry;
          fill_record <= '0;
          fill_home   <= '0;
          if (slot_stale) begin
            resolve_state <= R_IDLE;
          end else if (slot_found) begin
            fill_valid    <= 1'b1;
            fill_status   <= LOOKUP_FOUND;
            fill_record   <= slot_record;
            fill_home     <= slot_home;
            resolve_state <= R_IDLE;
          end else if (search_hit) begin
            if (!disp_stash_read) begin
              resolve_state <= R_STASH_FILL;
            end
          end else if (!slot_create) begin
            fill_valid    <= 1'b1;
            fill_status   <= LOOKUP_ABSENT;
            resolve_state <= R_IDLE;
          end else if (!alloc_ok && !alloc_empty) begin
            // the handle stack is refilling
            resolve_state <= R_DECIDE;
          end else if (!alloc_ok) begin
            fill_valid    <= 1'b1;
            fill_status   <= LOOKUP_REFUSED;
            resolve_state <= R_IDLE;
          end else if (free1_any || free2_any) begin
            claim_valid <= 1'b1;
            claim_bucket <= claim_target;
            claim_way <= free1_any ? free1_way : free2_way;
            fill_record <= new_record;
            resolve_state <= R_WRITE;
          end else if (resolver_stash_write) begin
            fill_valid    <= 1'b1;
            fill_status   <= LOOKUP_CREATED;
            fill_record   <= new_record;
            fill_home     <= '{in_stash: 1'b1, bucket: '0, way: '0, stash_slot: stash_free_slot};
            resolve_state <= R_IDLE;
          end else if (!stash_free_found) begin
            fill_valid         <= 1'b1;
            fill_status        <= LOOKUP_REFUSED;
            fill_home.in_stash <= 1'b1;
            resolve_state      <= R_IDLE;
          end
        end
        R_STASH_FILL: begin
          fill_valid    <= 1'b1;
          fill_status   <= LOOKUP_FOUND;
          fill_record   <= stash_read_record;
          fill_home     <= '{in_stash: 1'b1, bucket: '0, way: '0, stash_slot: search_slot};
          resolve_state <= R_IDLE;
        end
        R_WRITE: begin
          if (resolver_wr_ready) begin
            fill_valid <= 1'b1;
            fill_status <= LOOKUP_CREATED;
            fill_home <= '{
                in_stash: 1'b0,
                bucket: claim_bucket,
                way: claim_way,
                stash_slot: '0
            };
            claim_valid <= 1'b0;
            resolve_state <= R_IDLE;
          end
        end
        default: resolve_state <= R_IDLE;
      endcase
    end
  end

  assign table_port.fill_valid = fill_valid;
  assign table_port.fill_entry = fill_entry;
  assign table_port.fill_status = fill_status;
  assign table_port.fill_record = fill_record;
  assign table_port.fill_home = fill_home;

  // writes: sweep, displacement, then creations
  assign disp_wr_ready = !sweep_wr && disp_wr_valid && mem_wr.req_ready;
  assign resolver_wr_ready = !sweep_wr && !disp_wr_valid && resolve_state == R_WRITE &&
      mem_wr.req_ready;

  always_comb begin
    mem_wr.req_valid = 1'b0;
    mem_wr.req_addr  = '0;
    mem_wr.req_data  = '0;
    if (sweep_wr) begin
      mem_wr.req_valid = 1'b1;
      mem_wr.req_addr  = cfg.base_flow_table + (mem_addr_t'(sweep_index) << 6);
    end else if (disp_wr_valid) begin
      mem_wr.req_valid = 1'b1;
      mem_wr.req_addr  = disp_wr_addr;
      mem_wr.req_data  = data_t'(disp_wr_data);
    end else if (resolve_state == R_WRITE) begin
      mem_wr.req_valid = 1'b1;
      mem_wr.req_addr  = record_addr(cfg.base_flow_table, claim_bucket, claim_way);
      mem_wr.req_data  = data_t'(fill_record);
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // created records are written through by the engine, and writes ask for no completion
  logic unused;
  assign unused = table_port.claim_release_valid ^ (^table_port.claim_release_bucket) ^
      mem_wr.rsp_valid ^ (^mem_wr.rsp_tag);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign mem_wr.req_strb = '1;
  assign mem_wr.req_ack = 1'b0;
  assign mem_wr.req_tag = '0;

  // stash ports: displacement, creations, then write-backs from the cache
  assign stash_wb_take = rst_n && !disp_stash_free && !resolver_stash_write;
  assign table_port.stash_wb_ready = stash_wb_take;

  always_comb begin
    stash_write        = 1'b0;
    stash_write_slot   = stash_free_slot;
    stash_write_record = new_record;
    stash_write_keep   = 1'b1;
    if (disp_stash_free) begin
      stash_write        = 1'b1;
      stash_write_slot   = disp_stash_free_slot;
      stash_write_record = '0;
      stash_write_keep   = 1'b0;
    end else if (resolver_stash_write) begin
      stash_write = 1'b1;
    end else if (table_port.stash_wb_valid) begin
      stash_write        = 1'b1;
      stash_write_slot   = table_port.stash_wb_slot;
      stash_write_record = table_port.stash_wb_record;
      stash_write_keep   = table_port.stash_wb_record.fields.valid;
    end
  end

  assign stash_read = disp_stash_read || (resolve_state == R_DECIDE && search_hit);
  assign stash_read_slot = disp_stash_read ? disp_stash_read_slot : search_slot;

  cro_flow_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .base           (cfg.base_flow_table),
      .intake         (intake),
      .intake_found   (intake_found),
      .miss_entry     (table_port.miss_entry),
      .miss_key       (table_port.miss_key),
      .miss_bucket1   (table_port.miss_bucket1),
      .miss_bucket2   (table_port.miss_bucket2),
      .miss_may_create(table_port.miss_may_create),
      .lock_valid     (lock_valid),
      .lock_bucket    (lock_bucket),
      .take_valid     (take_valid),
      .take_bucket    (take_bucket),
      .claim_valid    (claim_valid),
      .claim_bucket   (claim_bucket),
      .claim_take     (claim_take),
      .claim_target   (claim_target),
      .rd_take        (lookup_rd_take),
      .rd_found       (lookup_rd_found),
      .rd_addr        (lookup_rd_addr),
      .rd_tag         (lookup_rd_tag),
      .rsp_valid      (mem_rd.rsp_valid),
      .rsp_disp       (rsp_disp),
      .rsp_slot       (rsp_slot),
      .rsp_second     (rsp_second),
      .rsp_way        (rsp_way),
      .rsp_last       (mem_rd.rsp_last),
      .rsp_record     (rsp_record),
      .pick_found     (pick_found),
      .pick_slot      (pick_slot),
      .resolve_slot   (resolve_slot),
      .resolve_read   (resolve_state == R_SEARCH),
      .resolve_restart(resolve_restart),
      .resolve_done   (resolve_done),
      .held           (slots_held),
      .slot_entry     (slot_entry),
      .slot_key       (slot_key),
      .slot_bucket1   (slot_bucket1),
      .slot_bucket2   (slot_bucket2),
      .slot_create    (slot_create),
      .slot_stale     (slot_stale),
      .slot_found     (slot_found),
      .slot_record    (slot_record),
      .slot_home      (slot_home),
      .slot_free1     (slot_free1),
      .slot_free2     (slot_free2)
  );

  cro_flow_stash u_stash (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (handles_init),
      .find_key     (find_key),
      .find_hit     (find_hit),
      .find_slot    (find_slot),
      .exclude_valid(from_valid),
      .exclude_slot (from_slot),
      .free_found   (stash_free_found),
      .free_slot    (stash_free_slot),
      .write        (stash_write),
      .write_slot   (stash_write_slot),
      .write_record (stash_write_record),
      .write_keep   (stash_write_keep),
      .read         (stash_read),
      .read_slot    (stash_read_slot),
      .read_record  (stash_read_record),
      .used         (stash_used_map),
      .peek_slot    (peek_slot),
      .peek_key     (peek_key),
      .used_count   (stash_used)
  );

  cro_flow_disp u_disp (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .enable           (table_ready && !slots_held),
      .claim_valid      (claim_valid),
      .claim_bucket     (claim_bucket),
      .resolver_deciding(resolve_state == R_DECIDE || resolve_state == R_SEARCH),
      .lock_valid       (lock_valid),
      .lock_bucket      (lock_bucket),
      .take_valid       (take_valid),
      .take_bucket      (take_bucket),
      .from_valid       (from_valid),
      .from_slot        (from_slot),
      .stash_used       (stash_used_map),
      .peek_slot        (peek_slot),
      .peek_key         (peek_key),
      .stash_read       (disp_stash_read),
      .stash_read_slot  (disp_stash_read_slot),
      .stash_read_record(stash_read_record),
      .stash_free       (disp_stash_free),
      .stash_free_slot  (disp_stash_free_slot),
      .rd_valid         (disp_rd_valid),
      .rd_ready         (disp_rd_ready),
      .rd_addr          (disp_rd_addr),
      .rd_beats         (disp_rd_beats),
      .rd_tag           (disp_rd_tag),
      .rsp_valid        (mem_rd.rsp_valid),
      .rsp_mine         (rsp_disp),
      .rsp_tag          (mem_rd.rsp_tag),
      .rsp_way          (rsp_way),
      .rsp_last         (mem_rd.rsp_last),
      .rsp_record       (rsp_record),
      .wr_valid         (disp_wr_valid),
      .wr_ready         (disp_wr_ready),
      .wr_addr          (disp_wr_addr),
      .wr_data          (disp_wr_data),
      .rehome_valid     (table_port.rehome_valid),
      .rehome_ready     (table_port.rehome_ready),
      .rehome_key       (table_port.rehome_key),
      .rehome_from      (table_port.rehome_from),
      .rehome_to        (table_port.rehome_to),
      .rehome_set       (rehome_set),
      .ack_valid        (table_port.rehome_ack_valid),
      .ack_cached       (table_port.rehome_ack_cached),
      .ack_record       (table_port.rehome_ack_record),
      .unpin_valid      (table_port.unpin_valid),
      .unpin_key        (table_port.unpin_key)
  );

endmodule
