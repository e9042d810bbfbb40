module cro_emit
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the unit reads only the scanner and context fields
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cro_pay_if.sink      cut      [LANES],
    cro_notice_if.lane   notice   [LANES],
    cro_drain_if.lane    drain    [LANES],
    cro_axis_if.source   scan     [LANES],
    cro_axis_if.sink     ctx      [LANES],
    cro_req_if.source    done     [LANES],
    cro_mem_rd_if.client mem_rd,
    cro_mem_wr_if.client mem_wr,
    cro_event_if.source  event_out,
    cro_stat_if.source   stat
);

  flow_id_t [LANES-1:0] look_flow_id;
  logic [LANES-1:0] look_dir;
  logic [LANES-1:0] look_present;
  logic [LANES-1:0] look_ready;
  logic [LANES-1:0] look_busy;
  cache_index_t [LANES-1:0] look_index;
  logic [CACHE_ENTRIES-1:0] entry_ready;
  logic [LANES-1:0] prefetch_valid;
  flow_id_t [LANES-1:0] prefetch_flow_id;
  logic [LANES-1:0] prefetch_dir;
  logic [LANES-1:0] prefetch_ctx_valid;
  logic [LANES-1:0] claim_valid;
  flow_id_t [LANES-1:0] claim_flow_id;
  logic [LANES-1:0] claim_dir;
  logic [LANES-1:0] claim_ctx_valid;
  logic [LANES-1:0] claim_grant;
  logic [LANES-1:0] claim_present;
  cache_index_t [LANES-1:0] claim_index;
  logic [LANES-1:0] rsp_valid;
  data_t rsp_data;
  logic [LANES-1:0] rsp_fresh;
  logic [LANES-1:0] rsp_mode;
  logic [LANES-1:0] rsp_count_known;
  count_t [LANES-1:0] rsp_count;
  cache_index_t [LANES-1:0] rsp_index;
  logic [LANES-1:0] update_valid;
  logic [LANES-1:0] update_ready;
  cache_index_t [LANES-1:0] update_index;
  data_t [LANES-1:0] update_data;
  logic [LANES-1:0] update_mode;
  count_t [LANES-1:0] update_count;

  logic [LANES-1:0][31:0] delivered_packets;
  logic [LANES-1:0] stat_bytes_inc;
  count_t [LANES-1:0] stat_bytes;
  logic [LANES-1:0] stat_burst_inc;
  logic [LANES-1:0] stat_miss_inc;

  // drain slots will raise this while one waits for its lane, and until then the cut-through
  // queue is the only source, so its bursts never end at the quantum
  logic [LANES-1:0] drain_waiting;

  assign drain_waiting = '0;

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    scan_user_t scan_user;

    cro_emit_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .replay_length       (cfg.replay_length),
        .quantum_bytes       (cfg.quantum_bytes),
        .other_source_waiting(drain_waiting[l]),
        .cut_valid           (cut[l].valid),
        .cut_ready           (cut[l].ready),
        .cut_data            (cut[l].data),
        .cut_keep            (cut[l].keep),
        .cut_last            (cut[l].last),
        .cut_meta            (cut[l].meta),
        .notice_valid        (notice[l].valid),
        .notice_flow_id      (notice[l].flow_id),
        .notice_dir          (notice[l].dir),
        .notice_ctx_valid    (notice[l].ctx_valid),
        .scan_tvalid         (scan[l].tvalid),
        .scan_tready         (scan[l].tready),
        .scan_tdata          (scan[l].tdata),
        .scan_tkeep          (scan[l].tkeep),
        .scan_tlast          (scan[l].tlast),
        .scan_tuser          (scan_user),
        .ctx_tvalid          (ctx[l].tvalid),
        .ctx_tready          (ctx[l].tready),
        .ctx_tdata           (ctx[l].tdata),
        .look_flow_id        (look_flow_id[l]),
        .look_dir            (look_dir[l]),
        .look_present        (look_present[l]),
        .look_ready          (look_ready[l]),
        .look_busy           (look_busy[l]),
        .look_index          (look_index[l]),
        .entry_ready         (entry_ready),
        .prefetch_valid      (prefetch_valid[l]),
        .prefetch_flow_id    (prefetch_flow_id[l]),
        .prefetch_dir        (prefetch_dir[l]),
        .prefetch_ctx_valid  (prefetch_ctx_valid[l]),
        .claim_valid         (claim_valid[l]),
        .claim_flow_id       (claim_flow_id[l]),
        .claim_dir           (claim_dir[l]),
        .claim_ctx_valid     (claim_ctx_valid[l]),
        .claim_grant         (claim_grant[l]),
        .claim_present       (claim_present[l]),
        .claim_index         (claim_index[l]),
        .rsp_valid           (rsp_valid[l]),
        .rsp_data            (rsp_data),
        .rsp_fresh           (rsp_fresh[l]),
        .rsp_mode            (rsp_mode[l]),
        .rsp_count_known     (rsp_count_known[l]),
        .rsp_count           (rsp_count[l]),
        .rsp_index           (rsp_index[l]),
        .update_valid        (update_valid[l]),
        .update_ready        (update_ready[l]),
        .update_index        (update_index[l]),
        .update_data         (update_data[l]),
        .update_mode         (update_mode[l]),
        .update_count        (update_count[l]),
        .delivered_packets   (delivered_packets[l]),
        .stat_bytes_inc      (stat_bytes_inc[l]),
        .stat_bytes          (stat_bytes[l]),
        .stat_burst_inc      (stat_burst_inc[l]),
        .stat_miss_inc       (stat_miss_inc[l])
    );

    assign scan[l].tuser      = scan_user;

    // drain slots are not built yet, so nothing is popped and nothing is reported done
    assign drain[l].pop_ready = 1'b0;
    assign done[l].valid      = 1'b0;
    assign done[l].req        = '0;
  end

  // context cache and slots
  logic cmd_valid;
  logic cmd_space;
  logic cmd_write;
  dir_key_t cmd_write_key;
  data_t cmd_write_data;
  logic cmd_read;
  dir_key_t cmd_read_key;
  cache_index_t cmd_read_index;
  logic fill_valid;
  cache_index_t fill_index;
  data_t fill_data;

  cro_emit_cache u_cache (
      .clk               (clk),
      .rst_n             (rst_n),
      .replay_mode       (cfg.replay_mode),
      .look_flow_id      (look_flow_id),
      .look_dir          (look_dir),
      .look_present      (look_present),
      .look_ready        (look_ready),
      .look_busy         (look_busy),
      .look_index        (look_index),
      .entry_ready       (entry_ready),
      .prefetch_valid    (prefetch_valid),
      .prefetch_flow_id  (prefetch_flow_id),
      .prefetch_dir      (prefetch_dir),
      .prefetch_ctx_valid(prefetch_ctx_valid),
      .claim_valid       (claim_valid),
      .claim_flow_id     (claim_flow_id),
      .claim_dir         (claim_dir),
      .claim_ctx_valid   (claim_ctx_valid),
      .claim_grant       (claim_grant),
      .claim_present     (claim_present),
      .claim_index       (claim_index),
      .rsp_valid         (rsp_valid),
      .rsp_data          (rsp_data),
      .rsp_fresh         (rsp_fresh),
      .rsp_mode          (rsp_mode),
      .rsp_count_known   (rsp_count_known),
      .rsp_count         (rsp_count),
      .rsp_index         (rsp_index),
      .update_valid      (update_valid),
      .update_ready      (update_ready),
      .update_index      (update_index),
      .update_data       (update_data),
      .update_mode       (update_mode),
      .update_count      (update_count),
      .cmd_valid         (cmd_valid),
      .cmd_space         (cmd_space),
      .cmd_write         (cmd_write),
      .cmd_write_key     (cmd_write_key),
      .cmd_write_data    (cmd_write_data),
      .cmd_read          (cmd_read),
      .cmd_read_key      (cmd_read_key),
      .cmd_read_index    (cmd_read_index),
      .fill_valid        (fill_valid),
      .fill_index        (fill_index),
      .fill_data         (fill_data)
  );

  cro_emit_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .base_context  (cfg.base_context),
      .cmd_valid     (cmd_valid),
      .cmd_space     (cmd_space),
      .cmd_write     (cmd_write),
      .cmd_write_key (cmd_write_key),
      .cmd_write_data(cmd_write_data),
      .cmd_read      (cmd_read),
      .cmd_read_key  (cmd_read_key),
      .cmd_read_index(cmd_read_index),
      .mem_rd        (mem_rd),
      .mem_wr        (mem_wr),
      .fill_valid    (fill_valid),
      .fill_index    (fill_index),
      .fill_data     (fill_data)
  );

  // no emit condition is rare enough to be an event
  assign event_out.valid      = 1'b0;
  assign event_out.event_data = '0;

  // statistics
  logic [STATS-1:0] stat_inc;
  logic [STATS-1:0][15:0] stat_amount;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        stat_inc[STAT_CUT_BYTES+l]       <= stat_bytes_inc[l];
        stat_inc[STAT_DELIVERED_BYTES+l] <= stat_bytes_inc[l];
        stat_inc[STAT_BURSTS+l]          <= stat_burst_inc[l];
        stat_inc[STAT_CONTEXT_MISSES+l]  <= stat_miss_inc[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      stat_amount[STAT_CUT_BYTES+l]       <= 16'(stat_bytes[l]);
      stat_amount[STAT_DELIVERED_BYTES+l] <= 16'(stat_bytes[l]);
      stat_amount[STAT_BURSTS+l]          <= 16'd1;
      stat_amount[STAT_CONTEXT_MISSES+l]  <= 16'd1;
    end
  end

  assign stat.inc    = stat_inc;
  assign stat.amount = stat_amount;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // drain inputs, done ready, notice stream-end flags and the packet counts wait for the drain slots
  logic [LANES-1:0] unused;

  for (genvar l = 0; l < LANES; l++) begin : g_unused
    assign unused[l] = (^delivered_packets[l]) ^ drain[l].pop_valid ^ (^drain[l].pop)
        ^ drain[l].extend_valid ^ drain[l].extend_dir ^ (^drain[l].extend_flow_id)
        ^ (^drain[l].extend_stop) ^ drain[l].extend_end_of_stream ^ drain[l].extend_abort
        ^ drain[l].finish_valid ^ drain[l].finish_dir ^ (^drain[l].finish_flow_id) ^ done[l].ready ^ notice[l].end_of_stream ^ notice[l].abort
        ^ (^ctx[l].tkeep) ^ ctx[l].tlast ^ (^ctx[l].tuser);
  end
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
