module cro_age_track
  import cro_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           cro_track_if.age  track,
    input  logic             pressure,
           cro_req_if.source flush,
    input  logic             flush_done,
    output logic             flush_sent
);

  localparam int ENTRIES = 16;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int GROUPS = ENTRIES / 4;
  localparam int HOLD_CYCLES = 2;

  typedef logic [BLOCK_PTR_W:0] blocks_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    flow_id_t  flow_id;
    logic      dir;
    blocks_t   blocks;
    logic      keyed;
    flow_key_t key;
  } report_t;

  typedef struct packed {
    index_t  index;
    blocks_t blocks;
    logic    valid;
  } pick_t;

  // smaller count wins, the lower index on a tie
  function automatic pick_t smaller(pick_t a, pick_t b);
    return b.blocks < a.blocks ? b : a;
  endfunction

  // a valid entry beats an empty one, then the larger count, then the lower index
  function automatic pick_t larger(pick_t a, pick_t b);
    if (b.valid && (!a.valid || b.blocks > a.blocks)) begin
      return b;
    end
    return a;
  endfunction

  logic                                  report_valid;
  report_t                               report;
  logic      [              ENTRIES-1:0] entry_valid;
  flow_id_t  [              ENTRIES-1:0] entry_flow;
  logic      [              ENTRIES-1:0] entry_dir;
  blocks_t   [              ENTRIES-1:0] entry_blocks;
  flow_key_t                             entry_key     [ENTRIES];

  logic      [              ENTRIES-1:0] hit;
  logic                                  hit_any;
  logic                                  free_any;
  index_t                                free_index;
  logic                                  replace;
  index_t                                target;

  pick_t                                 min_group     [ GROUPS];
  pick_t                                 max_group     [ GROUPS];
  index_t                                min_index;
  index_t                                max_index;
  logic                                  max_valid;
  logic      [$clog2(HOLD_CYCLES+1)-1:0] hold;
  logic                                  select;
  logic                                  busy;
  flow_id_t                              busy_flow;
  logic                                  busy_dir;
  logic                                  covered;
  logic                                  request_valid;
  ctl_req_t                              request_next;
  ctl_req_t                              request;

  // report stage, one report accepted every cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= track.valid;
    end
  end

  always_ff @(posedge clk) begin
    report.flow_id <= track.flow_id;
    report.dir     <= track.dir;
    report.blocks  <= track.blocks;
    report.keyed   <= track.keyed;
    report.key     <= track.key;
  end

  // match, free slot and replacement target
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      hit[i] = entry_valid[i] && entry_flow[i] == report.flow_id && entry_dir[i] == report.dir;
    end
    hit_any = hit != '0;
  end

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!entry_valid[i]) begin
        free_any   = 1'b1;
        free_index = index_t'(i);
      end
    end
  end

  // A report of the direction whose flush is on its way was made before the flush reached
  // cro_seg, so the flush covers it.
  assign covered = busy && report.flow_id == busy_flow && report.dir == busy_dir;

  // The minimum is two cycles old, so it is compared with the entry as it is now. A new
  // direction needs the key of its store, because the flush enters the lookup by key.
  assign replace = report_valid && !hit_any && !covered && report.keyed && report.blocks != '0 &&
      (free_any || report.blocks > entry_blocks[min_index]);
  assign target = free_any ? free_index : min_index;

  // Flushes go one at a time, the next once the last has left dispatch, so that they reach
  // cro_seg in the order chosen although a flush waits behind its own flow's packets.
  assign select = pressure && !busy && hold == '0 && max_valid && entry_valid[max_index] &&
      (!request_valid || flush.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (select) begin
      busy <= 1'b1;
    end else if (flush_done) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      busy_flow <= entry_flow[max_index];
      busy_dir  <= entry_dir[max_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (select) begin
      hold <= HOLD_CYCLES[$bits(hold)-1:0];
    end else if (hold != '0) begin
      hold <= hold - 1'b1;
    end
  end

  // table update: the selected entry leaves first, so a report for it is covered by the flush,
  // and a new direction written into its slot replaces it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic taken;
        taken = select && max_index == index_t'(i);
        if (taken) begin
          entry_valid[i] <= 1'b0;
        end else if (report_valid && hit[i] && report.blocks == '0) begin
          entry_valid[i] <= 1'b0;
        end
        if (replace && target == index_t'(i)) begin
          entry_valid[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (replace && target == index_t'(i)) begin
        entry_flow[i]   <= report.flow_id;
        entry_dir[i]    <= report.dir;
        entry_blocks[i] <= report.blocks;
        entry_key[i]    <= report.key;
      end else if (report_valid && hit[i]) begin
        entry_blocks[i] <= report.blocks;
      end
    end
  end

  // minimum and maximum trees, two compare levels per cycle
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      pick_t leaf[4];
      for (int k = 0; k < 4; k++) begin
        leaf[k].index  = index_t'(4 * g + k);
        leaf[k].blocks = entry_blocks[4*g+k];
        leaf[k].valid  = entry_valid[4*g+k];
      end
      min_group[g] <= smaller(smaller(leaf[0], leaf[1]), smaller(leaf[2], leaf[3]));
      max_group[g] <= larger(larger(leaf[0], leaf[1]), larger(leaf[2], leaf[3]));
    end
  end

  // only the index of the minimum and the index and valid bit of the maximum are kept
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    pick_t low;
    pick_t high;
    low  = smaller(smaller(min_group[0], min_group[1]), smaller(min_group[2], min_group[3]));
    high = larger(larger(max_group[0], max_group[1]), larger(max_group[2], max_group[3]));
    if (!rst_n) begin
      min_index <= '0;
      max_index <= '0;
      max_valid <= 1'b0;
    end else begin
      min_index <= low.index;
      max_index <= high.index;
      max_valid <= high.valid;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // flush request slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (select) begin
      request_valid <= 1'b1;
    end else if (flush.ready) begin
      request_valid <= 1'b0;
    end
  end

  always_comb begin
    request_next         = '0;
    request_next.source  = SOURCE_AGE_FLUSH;
    request_next.key     = entry_key[max_index];
    request_next.flow_id = entry_flow[max_index];
    request_next.dir     = entry_dir[max_index];
    request_next.detail  = 32'(entry_blocks[max_index]);
  end

  always_ff @(posedge clk) begin
    if (select) begin
      request <= request_next;
    end
  end

  assign flush.valid = rst_n && request_valid;
  assign flush.req   = request;
  assign flush_sent  = flush.valid && flush.ready;

endmodule
