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

    input logic     [LANES-1:0] prefetch_valid,
    input flow_id_t [LANES-1:0] prefetch_flow_id,
    input logic     [LANES-1:0] prefetch_dir,
    input logic     [LANES-1:0] prefetch_ctx_valid,

    input  logic         [LANES-1:0] claim_valid,
    input  flow_id_t     [LANES-1:0] claim_flow_id,
    input  logic         [LANES-1:0] claim_dir,
    input  logic         [LANES-1:0] claim_ctx_valid,
    output logic         [LANES-1:0] claim_grant,
    output logic         [LANES-1:0] claim_present,
    output cache_index_t [LANES-1:0] claim_index,
    output logic         [LANES-1:0] rsp_valid,
    output data_t                    rsp_data,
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

    output logic         cmd_valid,
    input  logic         cmd_space,
    output logic         cmd_write,
    output dir_key_t     cmd_write_key,
    output data_t        cmd_write_data,
    output logic         cmd_read,
    output dir_key_t     cmd_read_key,
    output cache_index_t cmd_read_index,

    input logic         fill_valid,
    input cache_index_t fill_index,
    input data_t        fill_data
);

  localparam int PREFETCH_DEPTH = 4;
  localparam int ALLOC_SOURCES = 2 * LANES;

  typedef struct packed {
    logic     valid;
    logic     filling;
    logic     busy;
    logic     dirty;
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
  logic [CACHE_SETS-1:0] victim_way;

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

  // read port: claims first, alternating between lanes
  always_comb begin
    claim_grant = '0;
    if (claim_ok[claim_priority]) begin
      claim_grant[claim_priority] = 1'b1;
    end else if (claim_ok[!claim_priority]) begin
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

  // prefetch queues, a full queue drops the hint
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
    // a full queue simply drops the hint
    logic unused;
    assign unused = in_ready ^ (|count);
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-but-set-variable
  end

  // allocation: absent claims before prefetches
  logic [ALLOC_SOURCES-1:0] alloc_request;
  logic [ALLOC_SOURCES-1:0] alloc_select;
  logic [$clog2(ALLOC_SOURCES)-1:0] alloc_index;
  logic alloc_advance;
  alloc_req_t alloc;

  assign alloc_request = {prefetch_out_valid, claim_absent};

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
      alloc = prefetch_out[alloc_index[0]];
    end
  end

  cache_set_t alloc_set;
  dir_key_t alloc_key;
  logic alloc_valid;
  logic alloc_hit;
  logic alloc_found;
  logic [CACHE_WAY_W-1:0] alloc_way;
  logic alloc_need_read;
  logic alloc_need_cmd;
  logic alloc_do;
  logic [CACHE_WAYS-1:0] way_free;
  logic [CACHE_WAYS-1:0] way_evictable;
  logic cmd_pending;
  logic cmd_space_ok;

  assign alloc_valid = alloc_request != '0;
  assign alloc_set   = set_of(alloc.flow_id.handle, alloc.dir);
  assign alloc_key   = key_of(alloc.flow_id.handle, alloc.dir);

  always_comb begin
    alloc_hit = 1'b0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      way_free[w] = !tags[alloc_set][w].valid;
      // an entry claimed in this cycle is about to turn busy
      way_evictable[w] = tags[alloc_set][w].valid && !tags[alloc_set][w].busy
          && !tags[alloc_set][w].filling;
      for (int l = 0; l < LANES; l++) begin
        if (claim_grant[l] && (claim_set[l] == alloc_set)
            && (claim_way[l] == CACHE_WAY_W'(unsigned'(w)))) begin
          way_evictable[w] = 1'b0;
        end
      end
      if (tags[alloc_set][w].valid && (tags[alloc_set][w].key == alloc_key)) begin
        alloc_hit = 1'b1;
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

  assign alloc_need_read = tags[alloc_set][alloc_way].valid && tags[alloc_set][alloc_way].dirty;
  assign alloc_need_cmd = alloc_need_read || alloc.ctx_valid;
  assign alloc_do = alloc_valid && !alloc_hit && alloc_found
      && !(alloc_need_read && (claim_grant != '0)) && !(alloc_need_cmd && !cmd_space_ok);

  // a miss with every way pinned is dropped, the lane claims again later
  assign alloc_advance = alloc_valid && (alloc_hit || !alloc_found || alloc_do);

  for (genvar l = 0; l < LANES; l++) begin : g_prefetch_pop
    assign prefetch_out_ready[l] = alloc_advance && alloc_select[LANES+l];
  end

  // the slot queue keeps room for the command still waiting for its victim data
  assign cmd_space_ok = cmd_space;

  // data ram
  logic ram_we;
  cache_index_t ram_waddr;
  data_t ram_wdata;
  logic ram_re;
  cache_index_t ram_raddr;
  data_t ram_rdata;

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(CACHE_ENTRIES)
  ) u_data (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // write port: fills cannot wait, updates alternate between lanes
  logic update_priority;

  always_comb begin
    update_ready = '0;
    ram_we       = 1'b0;
    ram_waddr    = fill_index;
    ram_wdata    = fill_data;
    if (fill_valid) begin
      ram_we = 1'b1;
    end else if (update_valid[update_priority]) begin
      update_ready[update_priority] = rst_n;
    end else if (update_valid[!update_priority]) begin
      update_ready[!update_priority] = rst_n;
    end
    for (int l = 0; l < LANES; l++) begin
      if (update_ready[l]) begin
        ram_we    = 1'b1;
        ram_waddr = update_index[l];
        ram_wdata = update_data[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_priority <= 1'b0;
    end else if (update_valid != '0 && !fill_valid) begin
      update_priority <= !update_priority;
    end
  end

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = {alloc_set, alloc_way};
    for (int l = 0; l < LANES; l++) begin
      if (claim_grant[l]) begin
        ram_re    = 1'b1;
        ram_raddr = {claim_set[l], claim_way[l]};
      end
    end
    if (alloc_do && alloc_need_read) begin
      ram_re = 1'b1;
    end
  end

  // claim responses
  logic [LANES-1:0] claim_fresh;

  for (genvar l = 0; l < LANES; l++) begin : g_fresh
    assign claim_fresh[l] = !claim_ctx_valid[l] || !tags[claim_set[l]][claim_way[l]].has_data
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

  assign rsp_data = ram_rdata;

  // slot command, pushed once the victim data is out of the ram
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_pending <= 1'b0;
    end else begin
      cmd_pending <= alloc_do && alloc_need_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_do) begin
      cmd_write      <= alloc_need_read;
      cmd_write_key  <= tags[alloc_set][alloc_way].key;
      cmd_read       <= alloc.ctx_valid;
      cmd_read_key   <= alloc_key;
      cmd_read_index <= {alloc_set, alloc_way};
    end
  end

  assign cmd_valid      = cmd_pending;
  assign cmd_write_data = ram_rdata;

  // tag state
  cache_set_t [LANES-1:0] update_set;
  logic [LANES-1:0][CACHE_WAY_W-1:0] update_way;
  cache_set_t fill_set;
  logic [CACHE_WAY_W-1:0] fill_way;

  assign {fill_set, fill_way} = fill_index;

  for (genvar l = 0; l < LANES; l++) begin : g_update_index
    assign {update_set[l], update_way[l]} = update_index[l];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          tags[s][w].valid   <= 1'b0;
          tags[s][w].filling <= 1'b0;
          tags[s][w].busy    <= 1'b0;
          tags[s][w].dirty   <= 1'b0;
        end
      end
      victim_way <= '0;
    end else begin
      if (alloc_do) begin
        tags[alloc_set][alloc_way] <= '{
            valid: 1'b1,
            filling: alloc.ctx_valid,
            busy: 1'b0,
            dirty: 1'b0,
            has_data: alloc.ctx_valid,
            mode: replay_mode,
            count_known: 1'b0,
            count: '0,
            key: alloc_key,
            gen: alloc.flow_id.gen
        };
        victim_way[alloc_set] <= !alloc_way;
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
    end
  end

  function automatic tag_t tag_written(tag_t entry, logic mode, count_t count);
    tag_t result;
    result             = entry;
    result.busy        = 1'b0;
    result.dirty       = 1'b1;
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
