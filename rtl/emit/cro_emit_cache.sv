module cro_emit_cache
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic replay_mode,

    input  flow_id_t     [        LANES-1:0] look_flow_id,
    input  logic         [        LANES-1:0] look_dir,
    output logic         [        LANES-1:0] look_present,
    output logic         [        LANES-1:0] look_ready,
    output logic         [        LANES-1:0] look_busy,
    output cache_index_t [        LANES-1:0] look_index,
    output logic         [CACHE_ENTRIES-1:0] entry_ready,

    input  flow_id_t [LANES-1:0] ahead_flow_id,
    input  logic     [LANES-1:0] ahead_dir,
    output logic     [LANES-1:0] ahead_ready,

    input  logic        [LANES-1:0] prefetch_valid,
    input  flow_id_t    [LANES-1:0] prefetch_flow_id,
    input  logic        [LANES-1:0] prefetch_dir,
    input  logic        [LANES-1:0] prefetch_ctx_valid,
    output logic        [LANES-1:0] prefetch_done,
    output logic        [LANES-1:0] parked_valid,
    output notice_seq_t [LANES-1:0] parked_seq,

    input logic         [LANES-1:0] release_valid,
    input cache_index_t [LANES-1:0] release_index,

    input  logic         [LANES-1:0] claim_valid,
    input  flow_id_t     [LANES-1:0] claim_flow_id,
    input  logic         [LANES-1:0] claim_dir,
    input  logic         [LANES-1:0] claim_ctx_valid,
    output logic         [LANES-1:0] claim_grant,
    output logic         [LANES-1:0] claim_present,
    output cache_index_t [LANES-1:0] claim_index,
    output logic         [LANES-1:0] rsp_valid,
    output data_t        [LANES-1:0] rsp_data,
    output logic         [LANES-1:0] rsp_fresh,
    output logic         [LANES-1:0] rsp_mode,
    output logic         [LANES-1:0] rsp_count_known,
    output count_t       [LANES-1:0] rsp_count,
    output cache_index_t [LANES-1:0] rsp_index,

    input  logic         [LANES-1:0] update_valid,
    output logic         [LANES-1:0] update_ready,
    input  cache_index_t [LANES-1:0] update_index,
    input  data_t        [LANES-1:0] update_data,
    input  logic         [LANES-1:0] update_mode,
    input  count_t       [LANES-1:0] update_count,

    output logic         read_valid,
    input  logic         read_space,
    output dir_key_t     read_key,
    output cache_index_t read_index,

    output logic     [WRITE_QUEUES-1:0] write_valid,
    input  logic     [WRITE_QUEUES-1:0] write_ready,
    output dir_key_t [WRITE_QUEUES-1:0] write_key,
    output data_t    [WRITE_QUEUES-1:0] write_data,

    input logic         fill_valid,
    input cache_index_t fill_index,
    input data_t        fill_data
);

  localparam int PREFETCH_DEPTH = NOTICE_DEPTH;
  localparam int ALLOC_SOURCES = 2 * LANES;
  localparam int REFS_W = $clog2(NOTICE_DEPTH * LANES + 1);

  typedef struct packed {
    logic     valid;
    logic     filling;
    logic     busy;
    logic     has_data;
    logic     mode;
    logic     count_known;
    count_t   count;
    dir_key_t key;
    gen_t     gen;
  } tag_t;

  typedef struct packed {
    flow_id_t flow_id;
    logic     dir;
    logic     ctx_valid;
  } alloc_req_t;

  tag_t tags[CACHE_SETS][CACHE_WAYS];
  logic [CACHE_SETS-1:0][CACHE_WAY_W-1:0] victim_way;

  // notices whose packets have not yet left the lane head hold their entry
  logic [REFS_W-1:0] refs[CACHE_SETS][CACHE_WAYS];

  function automatic dir_key_t key_of(handle_t handle, logic dir);
    return '{handle: handle, dir: dir};
  endfunction

  // lookups for the lane heads
  for (genvar l = 0; l < LANES; l++) begin : g_look
    cache_set_t look_set;
    logic [CACHE_WAYS-1:0] match;

    assign look_set = set_of(look_flow_id[l].handle, look_dir[l]);

    always_comb begin
      look_present[l] = 1'b0;
      look_ready[l]   = 1'b0;
      look_busy[l]    = 1'b0;
      look_index[l]   = {look_set, CACHE_WAY_W'(0)};
      for (int w = 0; w < CACHE_WAYS; w++) begin
        match[w] = tags[look_set][w].valid &&
            (tags[look_set][w].key == key_of(look_flow_id[l].handle, look_dir[l]));
        if (match[w]) begin
          look_present[l] = 1'b1;
          look_index[l]   = {look_set, CACHE_WAY_W'(unsigned'(w))};
          look_busy[l]    = tags[look_set][w].busy;
          look_ready[l]   = !tags[look_set][w].busy && !tags[look_set][w].filling;
        end
      end
    end
  end

  // lookups for the packet behind each lane head
  for (genvar l = 0; l < LANES; l++) begin : g_ahead
    cache_set_t ahead_set;

    assign ahead_set = set_of(ahead_flow_id[l].handle, ahead_dir[l]);

    always_comb begin
      ahead_ready[l] = 1'b0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (tags[ahead_set][w].valid && (tags[ahead_set][w].key == key_of(
                ahead_flow_id[l].handle, ahead_dir[l]
            ))) begin
          ahead_ready[l] = !tags[ahead_set][w].busy && !tags[ahead_set][w].filling;
        end
      end
    end
  end

  // entries a side queue may claim now
  always_comb begin
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        entry_ready[s*CACHE_WAYS+w] = tags[s][w].valid && !tags[s][w].busy && !tags[s][w].filling;
      end
    end
  end

  // claims
  cache_set_t [LANES-1:0] claim_set;
  logic [LANES-1:0][CACHE_WAY_W-1:0] claim_way;
  logic [LANES-1:0] claim_hit;
  logic [LANES-1:0] claim_absent;
  logic [LANES-1:0] claim_ok;
  logic claim_priority;

  for (genvar l = 0; l < LANES; l++) begin : g_claim
    always_comb begin
      claim_set[l]    = set_of(claim_flow_id[l].handle, claim_dir[l]);
      claim_way[l]    = '0;
      claim_hit[l]    = 1'b0;
      claim_absent[l] = claim_valid[l];
      claim_ok[l]     = 1'b0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (tags[claim_set[l]][w].valid && (tags[claim_set[l]][w].key == key_of(
                claim_flow_id[l].handle, claim_dir[l]
            ))) begin
          claim_way[l] = CACHE_WAY_W'(unsigned'(w));
          claim_absent[l] = 1'b0;
          claim_hit[l] = !tags[claim_set[l]][w].filling;
          claim_ok[l]     = claim_valid[l] && !tags[claim_set[l]][w].filling
              && !tags[claim_set[l]][w].busy;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_claim_where
    assign claim_present[l] = claim_valid[l] && !claim_absent[l];
    assign claim_index[l]   = {claim_set[l], claim_way[l]};
  end

  // read ports: one claim per bank, lanes alternating where both want the same bank
  always_comb begin
    claim_grant = '0;
    if (claim_ok[claim_priority]) begin
      claim_grant[claim_priority] = 1'b1;
    end
    if (claim_ok[!claim_priority] && !(claim_grant[claim_priority]
        && (claim_way[claim_priority][0] == claim_way[!claim_priority][0]))) begin
      claim_grant[!claim_priority] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_priority <= 1'b0;
    end else if (claim_grant != '0) begin
      claim_priority <= !claim_priority;
    end
  end

  // prefetch queues, one entry per notice in the lane, so no hint is dropped
  logic [LANES-1:0] prefetch_out_valid;
  logic [LANES-1:0] prefetch_out_ready;
  alloc_req_t [LANES-1:0] prefetch_out;

  for (genvar l = 0; l < LANES; l++) begin : g_prefetch
    logic in_ready;
    logic [$clog2(PREFETCH_DEPTH+1)-1:0] count;

    cro_fifo #(
        .WIDTH($bits(alloc_req_t)),
        .DEPTH(PREFETCH_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (prefetch_valid[l]),
        .in_ready (in_ready),
        .in_data  ({prefetch_flow_id[l], prefetch_dir[l], prefetch_ctx_valid[l]}),
        .out_valid(prefetch_out_valid[l]),
        .out_ready(prefetch_out_ready[l]),
        .out_data (prefetch_out[l]),
        .count    (count)
    );

    // slang lint_off unused-but-set-variable
    /* verilator lint_off UNUSEDSIGNAL */
    // the queue is as deep as the notice queue, and the checker reads its state
    logic unused;
    assign unused = in_ready ^ (|count);
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-but-set-variable
  end

  // a notice that finds every way of its set held is parked, one per lane, so the notices
  // behind it are not held up; the parked one and the queue head are offered in turn
  logic [LANES-1:0] park_turn;
  logic [LANES-1:0] offer_parked;
  logic [LANES-1:0] offer_valid;
  alloc_req_t [LANES-1:0] parked_req;
  alloc_req_t [LANES-1:0] offer;
  notice_seq_t [LANES-1:0] queue_seq;

  for (genvar l = 0; l < LANES; l++) begin : g_offer
    assign offer_parked[l] = parked_valid[l] && (park_turn[l] || !prefetch_out_valid[l]);
    assign offer_valid[l]  = prefetch_out_valid[l] || parked_valid[l];
    assign offer[l]        = offer_parked[l] ? parked_req[l] : prefetch_out[l];
  end

  // allocation: absent claims before prefetches
  logic [ALLOC_SOURCES-1:0] alloc_request;
  logic [ALLOC_SOURCES-1:0] alloc_select;
  logic [$clog2(ALLOC_SOURCES)-1:0] alloc_index;
  logic alloc_advance;
  alloc_req_t alloc;

  assign alloc_request = {offer_valid, claim_absent};

  cro_arb_rr #(
      .N(ALLOC_SOURCES)
  ) u_alloc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (alloc_request),
      .advance    (alloc_advance),
      .grant      (alloc_select),
      .grant_index(alloc_index)
  );

  always_comb begin
    if (alloc_index < $clog2(ALLOC_SOURCES)'(unsigned'(LANES))) begin
      alloc = '{
          flow_id: claim_flow_id[alloc_index[0]],
          dir: claim_dir[alloc_index[0]],
          ctx_valid: claim_ctx_valid[alloc_index[0]]
      };
    end else begin
      alloc = offer[alloc_index[0]];
    end
  end

  cache_set_t alloc_set;
  dir_key_t alloc_key;
  logic alloc_valid;
  logic alloc_hit;
  logic [CACHE_WAY_W-1:0] alloc_hit_way;
  logic alloc_found;
  logic [CACHE_WAY_W-1:0] alloc_way;
  logic alloc_do;
  logic [CACHE_WAYS-1:0] way_free;
  logic [CACHE_WAYS-1:0] way_evictable;

  assign alloc_valid = alloc_request != '0;
  assign alloc_set   = set_of(alloc.flow_id.handle, alloc.dir);
  assign alloc_key   = key_of(alloc.flow_id.handle, alloc.dir);

  always_comb begin
    alloc_hit = 1'b0;
    alloc_hit_way = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      way_free[w] = !tags[alloc_set][w].valid;
      // an entry claimed in this cycle is about to turn busy
      way_evictable[w] = tags[alloc_set][w].valid && !tags[alloc_set][w].busy
          && !tags[alloc_set][w].filling && (refs[alloc_set][w] == '0);
      for (int l = 0; l < LANES; l++) begin
        if (claim_grant[l] && (claim_set[l] == alloc_set)
            && (claim_way[l] == CACHE_WAY_W'(unsigned'(w)))) begin
          way_evictable[w] = 1'b0;
        end
      end
      if (tags[alloc_set][w].valid && (tags[alloc_set][w].key == alloc_key)) begin
        alloc_hit = 1'b1;
        alloc_hit_way = CACHE_WAY_W'(unsigned'(w));
      end
    end

    alloc_found = 1'b1;
    alloc_way   = '0;
    if (way_free != '0) begin
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (way_free[w]) begin
          alloc_way = CACHE_WAY_W'(unsigned'(w));
        end
      end
    end else if (way_evictable[victim_way[alloc_set]]) begin
      alloc_way = victim_way[alloc_set];
    end else if (way_evictable != '0) begin
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (way_evictable[w]) begin
          alloc_way = CACHE_WAY_W'(unsigned'(w));
        end
      end
    end else begin
      alloc_found = 1'b0;
    end
  end

  // every write reaches DRAM when it is made, so an eviction needs no write-back
  assign alloc_do = alloc_valid && !alloc_hit && alloc_found && !(alloc.ctx_valid && !read_space);

  // a claim that finds every way held is dropped and the lane claims again later, while a
  // notice waits for a way, and the arbiter moves on meanwhile so the other lane is not held up
  logic alloc_taken;
  logic alloc_prefetch;

  assign alloc_taken = alloc_valid && (alloc_hit || alloc_do);
  assign alloc_prefetch = alloc_index >= $clog2(ALLOC_SOURCES)'(unsigned'(LANES));
  assign alloc_advance = alloc_valid;

  logic [LANES-1:0] park;

  for (genvar l = 0; l < LANES; l++) begin : g_prefetch_pop
    assign park[l] = alloc_valid && alloc_select[LANES+l] && !offer_parked[l] && !parked_valid[l]
        && !alloc_hit && !alloc_found;
    assign prefetch_out_ready[l] = alloc_select[LANES+l] && !offer_parked[l]
        && (alloc_taken || park[l]);
    assign prefetch_done[l] = prefetch_out_ready[l];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_valid <= '0;
      park_turn    <= '0;
      queue_seq    <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (park[l]) begin
          parked_valid[l] <= 1'b1;
        end else if (alloc_taken && alloc_select[LANES+l] && offer_parked[l]) begin
          parked_valid[l] <= 1'b0;
        end
        if (alloc_valid && alloc_select[LANES+l]) begin
          park_turn[l] <= !park_turn[l];
        end
        if (prefetch_out_ready[l]) begin
          queue_seq[l] <= queue_seq[l] + notice_seq_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (park[l]) begin
        parked_req[l] <= prefetch_out[l];
        parked_seq[l] <= queue_seq[l];
      end
    end
  end

  // data ram in two banks by the low way bit, each with a read port for claims and a write
  // port for a fill or an update
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = CACHE_ENTRIES / BANKS;

  typedef logic [CACHE_INDEX_W-2:0] bank_addr_t;

  logic [BANKS-1:0] ram_we;
  bank_addr_t [BANKS-1:0] ram_waddr;
  data_t [BANKS-1:0] ram_wdata;
  logic [BANKS-1:0] ram_re;
  bank_addr_t [BANKS-1:0] ram_raddr;
  data_t [BANKS-1:0] ram_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cro_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_data (
        .clk  (clk),
        .we   (ram_we[b]),
        .waddr(ram_waddr[b]),
        .wdata(ram_wdata[b]),
        .re   (ram_re[b]),
        .raddr(ram_raddr[b]),
        .rdata(ram_rdata[b])
    );
  end

  // fills cannot wait, each bank takes an update when it has no fill, lanes alternating where
  // both want one bank, and every update is written through
  logic update_priority;
  logic fill_bank;
  logic [LANES-1:0] update_bank;
  logic [LANES-1:0] update_open;

  assign fill_bank = fill_index[0];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      update_bank[l] = update_index[l][0];
      update_open[l] = update_valid[l] && write_ready[update_bank[l]]
          && !(fill_valid && (fill_bank == update_bank[l]));
    end
    update_ready = '0;
    if (update_open[update_priority]) begin
      update_ready[update_priority] = rst_n;
    end
    if (update_open[!update_priority] && !(update_ready[update_priority]
        && (update_bank[update_priority] == update_bank[!update_priority]))) begin
      update_ready[!update_priority] = rst_n;
    end
    for (int b = 0; b < BANKS; b++) begin
      ram_we[b]    = fill_valid && (fill_bank == 1'(unsigned'(b)));
      ram_waddr[b] = bank_addr_t'(fill_index >> 1);
      ram_wdata[b] = fill_data;
      for (int l = 0; l < LANES; l++) begin
        if (update_ready[l] && (update_bank[l] == 1'(unsigned'(b)))) begin
          ram_we[b]    = 1'b1;
          ram_waddr[b] = bank_addr_t'(update_index[l] >> 1);
          ram_wdata[b] = update_data[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_priority <= 1'b0;
    end else if (update_ready != '0) begin
      update_priority <= !update_priority;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_re[b]    = 1'b0;
      ram_raddr[b] = bank_addr_t'({claim_set[0], claim_way[0]} >> 1);
      for (int l = 0; l < LANES; l++) begin
        if (claim_grant[l] && (claim_way[l][0] == 1'(unsigned'(b)))) begin
          ram_re[b]    = 1'b1;
          ram_raddr[b] = bank_addr_t'({claim_set[l], claim_way[l]} >> 1);
        end
      end
    end
  end

  // claim responses
  logic [LANES-1:0] claim_fresh;

  // a present entry decides by its own tag, the notice's slot flag only sets up a new entry
  for (genvar l = 0; l < LANES; l++) begin : g_fresh
    assign claim_fresh[l] = !tags[claim_set[l]][claim_way[l]].has_data
        || (tags[claim_set[l]][claim_way[l]].mode != replay_mode)
        || (tags[claim_set[l]][claim_way[l]].gen != claim_flow_id[l].gen);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      rsp_valid <= claim_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (claim_grant[l]) begin
        rsp_fresh[l]       <= claim_fresh[l];
        rsp_mode[l]        <= replay_mode;
        rsp_count_known[l] <= claim_fresh[l] || tags[claim_set[l]][claim_way[l]].count_known;
        rsp_count[l]       <= claim_fresh[l] ? '0 : tags[claim_set[l]][claim_way[l]].count;
        rsp_index[l]       <= {claim_set[l], claim_way[l]};
      end
    end
  end

  logic [LANES-1:0] rsp_bank;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (claim_grant[l]) begin
        rsp_bank[l] <= claim_way[l][0];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_rsp_data
    assign rsp_data[l] = ram_rdata[rsp_bank[l]];
  end

  // tag state
  cache_set_t [LANES-1:0] update_set;
  logic [LANES-1:0][CACHE_WAY_W-1:0] update_way;
  cache_set_t fill_set;
  logic [CACHE_WAY_W-1:0] fill_way;

  assign {fill_set, fill_way} = fill_index;

  for (genvar l = 0; l < LANES; l++) begin : g_update_index
    assign {update_set[l], update_way[l]} = update_index[l];
  end

  // slot reads for new entries, slot writes for every update
  assign read_valid = alloc_do && alloc.ctx_valid;
  assign read_key   = alloc_key;
  assign read_index = {alloc_set, alloc_way};

  always_comb begin
    for (int q = 0; q < WRITE_QUEUES; q++) begin
      write_valid[q] = 1'b0;
      write_key[q]   = tags[update_set[0]][update_way[0]].key;
      write_data[q]  = update_data[0];
      for (int l = 0; l < LANES; l++) begin
        if (update_ready[l] && update_valid[l] && (update_bank[l] == 1'(unsigned'(q)))) begin
          write_valid[q] = 1'b1;
          write_key[q]   = tags[update_set[l]][update_way[l]].key;
          write_data[q]  = update_data[l];
        end
      end
    end
  end

  // a change of mode empties every slot, also one whose direction had no burst in the other mode
  logic mode_seen;
  logic mode_changed;

  assign mode_changed = replay_mode != mode_seen;

  always_ff @(posedge clk) begin
    mode_seen <= replay_mode;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          tags[s][w].valid   <= 1'b0;
          tags[s][w].filling <= 1'b0;
          tags[s][w].busy    <= 1'b0;
        end
      end
      victim_way <= '0;
    end else begin
      if (alloc_do) begin
        tags[alloc_set][alloc_way] <= '{
            valid: 1'b1,
            filling: alloc.ctx_valid,
            busy: 1'b0,
            has_data: alloc.ctx_valid,
            mode: replay_mode,
            count_known: 1'b0,
            count: '0,
            key: alloc_key,
            gen: alloc.flow_id.gen
        };
        victim_way[alloc_set] <= alloc_way + CACHE_WAY_W'(unsigned'(1));
      end

      for (int l = 0; l < LANES; l++) begin
        if (claim_grant[l]) begin
          tags[claim_set[l]][claim_way[l]].busy <= 1'b1;
          tags[claim_set[l]][claim_way[l]].gen  <= claim_flow_id[l].gen;
          if (claim_flow_id[l].gen != tags[claim_set[l]][claim_way[l]].gen) begin
            tags[claim_set[l]][claim_way[l]].has_data <= 1'b0;
          end
        end
        if (update_ready[l] && update_valid[l]) begin
          tags[update_set[l]][update_way[l]] <=
              tag_written(tags[update_set[l]][update_way[l]], update_mode[l], update_count[l]);
        end
      end

      if (fill_valid) begin
        tags[fill_set][fill_way].filling <= 1'b0;
      end

      if (mode_changed) begin
        for (int s = 0; s < CACHE_SETS; s++) begin
          for (int w = 0; w < CACHE_WAYS; w++) begin
            tags[s][w].has_data <= 1'b0;
          end
        end
      end
    end
  end

  // entry references: one per notice taken, returned when its packet leaves the lane head
  cache_set_t [LANES-1:0] release_set;
  logic [LANES-1:0][CACHE_WAY_W-1:0] release_way;
  cache_set_t refer_set;
  logic [CACHE_WAY_W-1:0] refer_way;
  logic refer;

  assign refer = alloc_taken && alloc_prefetch;
  assign refer_set = alloc_set;
  assign refer_way = alloc_hit ? alloc_hit_way : alloc_way;

  for (genvar l = 0; l < LANES; l++) begin : g_release
    assign {release_set[l], release_way[l]} = release_index[l];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          refs[s][w] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          refs[s][w] <= refs[s][w]
              + REFS_W'(refer && (refer_set == cache_set_t'(s))
                        && (refer_way == CACHE_WAY_W'(unsigned'(w))))
              - REFS_W'(release_valid[0] && (release_set[0] == cache_set_t'(s))
                        && (release_way[0] == CACHE_WAY_W'(unsigned'(w))))
              - REFS_W'(release_valid[1] && (release_set[1] == cache_set_t'(s))
                        && (release_way[1] == CACHE_WAY_W'(unsigned'(w))));
        end
      end
    end
  end

  function automatic tag_t tag_written(tag_t entry, logic mode, count_t count);
    tag_t result;
    result             = entry;
    result.busy        = 1'b0;
    result.has_data    = 1'b1;
    result.mode        = mode;
    result.count_known = 1'b1;
    result.count       = count;
    return result;
  endfunction

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // a hit on an entry still filling needs no action, the claim waits for it
  logic unused_hit;
  assign unused_hit = ^claim_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
