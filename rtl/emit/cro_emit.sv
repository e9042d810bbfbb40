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

    cro_pay_if.sink      cut       [LANES],
    cro_notice_if.lane   notice    [LANES],
    cro_drain_if.lane    drain     [LANES],
    cro_axis_if.source   scan      [LANES],
    cro_axis_if.sink     ctx       [LANES],
    cro_req_if.source    done      [LANES],
    cro_mem_rd_if.client drain_rd  [LANES],
    cro_free_if.source   drain_free[LANES],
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
  flow_id_t [LANES-1:0] ahead_flow_id;
  logic [LANES-1:0] ahead_dir;
  logic [LANES-1:0] ahead_ready;
  logic [LANES-1:0] prefetch_valid;
  flow_id_t [LANES-1:0] prefetch_flow_id;
  logic [LANES-1:0] prefetch_dir;
  logic [LANES-1:0] prefetch_ctx_valid;
  logic [LANES-1:0] prefetch_done;
  logic [LANES-1:0] parked_valid;
  notice_seq_t [LANES-1:0] parked_seq;
  logic [LANES-1:0] release_valid;
  cache_index_t [LANES-1:0] release_index;
  logic [LANES-1:0] claim_valid;
  flow_id_t [LANES-1:0] claim_flow_id;
  logic [LANES-1:0] claim_dir;
  logic [LANES-1:0] claim_ctx_valid;
  logic [LANES-1:0] claim_grant;
  logic [LANES-1:0] claim_present;
  cache_index_t [LANES-1:0] claim_index;
  logic [LANES-1:0] rsp_valid;
  data_t [LANES-1:0] rsp_data;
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
  logic [LANES-1:0] stat_cut;
  count_t [LANES-1:0] stat_bytes;
  logic [LANES-1:0] stat_burst_inc;
  logic [LANES-1:0] stat_miss_inc;
  logic [LANES-1:0] stat_gap_inc;
  seq_t [LANES-1:0] stat_gap_bytes;

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    scan_user_t scan_user;
    logic drain_valid;
    beat_t drain_beat;
    logic drain_more;
    logic drain_ctx_valid;
    seq_t drain_gap_bytes;
    logic drain_pop;
    logic [SIDE_QUEUES-1:0] side_bound;
    flow_id_t [SIDE_QUEUES-1:0] side_flow_id;
    logic [SIDE_QUEUES-1:0] side_dir;

    cro_emit_drain u_drain (
        .clk              (clk),
        .rst_n            (rst_n),
        .base_block_pool  (cfg.base_block_pool),
        .base_link_table  (cfg.base_link_table),
        .quantum_bytes    (cfg.quantum_bytes),
        .delivered_packets(delivered_packets[l]),
        .side_bound       (side_bound),
        .side_flow_id     (side_flow_id),
        .side_dir         (side_dir),
        .drain            (drain[l]),
        .done             (done[l]),
        .mem_rd           (drain_rd[l]),
        .free             (drain_free[l]),
        .beat_valid       (drain_valid),
        .beat             (drain_beat),
        .beat_more        (drain_more),
        .beat_ctx_valid   (drain_ctx_valid),
        .beat_gap_bytes   (drain_gap_bytes),
        .beat_pop         (drain_pop)
    );

    cro_emit_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .replay_length       (cfg.replay_length),
        .quantum_bytes       (cfg.quantum_bytes),
        .other_source_waiting(drain_valid),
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
        .drain_valid         (drain_valid),
        .drain_beat          (drain_beat),
        .drain_more          (drain_more),
        .drain_ctx_valid     (drain_ctx_valid),
        .drain_gap_bytes     (drain_gap_bytes),
        .drain_pop           (drain_pop),
        .side_bound          (side_bound),
        .side_flow_id        (side_flow_id),
        .side_dir            (side_dir),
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
        .ahead_flow_id       (ahead_flow_id[l]),
        .ahead_dir           (ahead_dir[l]),
        .ahead_ready         (ahead_ready[l]),
        .prefetch_valid      (prefetch_valid[l]),
        .prefetch_flow_id    (prefetch_flow_id[l]),
        .prefetch_dir        (prefetch_dir[l]),
        .prefetch_ctx_valid  (prefetch_ctx_valid[l]),
        .prefetch_done       (prefetch_done[l]),
        .parked_valid        (parked_valid[l]),
        .parked_seq          (parked_seq[l]),
        .release_valid       (release_valid[l]),
        .release_index       (release_index[l]),
        .claim_valid         (claim_valid[l]),
        .claim_flow_id       (claim_flow_id[l]),
        .claim_dir           (claim_dir[l]),
        .claim_ctx_valid     (claim_ctx_valid[l]),
        .claim_grant         (claim_grant[l]),
        .claim_present       (claim_present[l]),
        .claim_index         (claim_index[l]),
        .rsp_valid           (rsp_valid[l]),
        .rsp_data            (rsp_data[l]),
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
        .stat_cut            (stat_cut[l]),
        .stat_bytes          (stat_bytes[l]),
        .stat_burst_inc      (stat_burst_inc[l]),
        .stat_miss_inc       (stat_miss_inc[l]),
        .stat_gap_inc        (stat_gap_inc[l]),
        .stat_gap_bytes      (stat_gap_bytes[l])
    );

    assign scan[l].tuser = scan_user;
  end

  // context cache and slots
  logic read_valid;
  logic read_space;
  dir_key_t read_key;
  cache_index_t read_index;
  logic [WRITE_QUEUES-1:0] write_valid;
  logic [WRITE_QUEUES-1:0] write_ready;
  dir_key_t [WRITE_QUEUES-1:0] write_key;
  data_t [WRITE_QUEUES-1:0] write_data;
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
      .ahead_flow_id     (ahead_flow_id),
      .ahead_dir         (ahead_dir),
      .ahead_ready       (ahead_ready),
      .prefetch_valid    (prefetch_valid),
      .prefetch_flow_id  (prefetch_flow_id),
      .prefetch_dir      (prefetch_dir),
      .prefetch_ctx_valid(prefetch_ctx_valid),
      .prefetch_done     (prefetch_done),
      .parked_valid      (parked_valid),
      .parked_seq        (parked_seq),
      .release_valid     (release_valid),
      .release_index     (release_index),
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
      .read_valid        (read_valid),
      .read_space        (read_space),
      .read_key          (read_key),
      .read_index        (read_index),
      .write_valid       (write_valid),
      .write_ready       (write_ready),
      .write_key         (write_key),
      .write_data        (write_data),
      .fill_valid        (fill_valid),
      .fill_index        (fill_index),
      .fill_data         (fill_data)
  );

  cro_emit_slot u_slot (
      .clk         (clk),
      .rst_n       (rst_n),
      .base_context(cfg.base_context),
      .read_valid  (read_valid),
      .read_space  (read_space),
      .read_key    (read_key),
      .read_index  (read_index),
      .write_valid (write_valid),
      .write_ready (write_ready),
      .write_key   (write_key),
      .write_data  (write_data),
      .mem_rd      (mem_rd),
      .mem_wr      (mem_wr),
      .fill_valid  (fill_valid),
      .fill_index  (fill_index),
      .fill_data   (fill_data)
  );

  // no emit condition is rare enough to be an event
  assign event_out.valid      = 1'b0;
  assign event_out.event_data = '0;

  // statistics
  logic [STATS-1:0] stat_inc;
  logic [STATS-1:0][15:0] stat_amount;

  // A gap can be longer than one 16-bit increment. Skipped bytes are owed and paid out at up
  // to 65,535 a cycle, and the debt saturates.
  localparam int OWED_W = 40;
  localparam logic [OWED_W-1:0] PAY_MAX = OWED_W'(16'hffff);

  logic [LANES-1:0][OWED_W-1:0] gap_owed;
  logic [LANES-1:0][OWED_W-1:0] gap_pay;
  logic [LANES-1:0][  OWED_W:0] gap_next;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      gap_pay[l] = (gap_owed[l] > PAY_MAX) ? PAY_MAX : gap_owed[l];
      gap_next[l] = {1'b0, gap_owed[l] - gap_pay[l]}
          + ((OWED_W + 1)'(stat_gap_bytes[l]) & {(OWED_W + 1) {stat_gap_inc[l]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_owed <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        gap_owed[l] <= gap_next[l][OWED_W] ? '1 : gap_next[l][OWED_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        stat_inc[STAT_CUT_BYTES+l]       <= stat_bytes_inc[l] && stat_cut[l];
        stat_inc[STAT_DELIVERED_BYTES+l] <= stat_bytes_inc[l];
        stat_inc[STAT_BURSTS+l]          <= stat_burst_inc[l];
        stat_inc[STAT_CONTEXT_MISSES+l]  <= stat_miss_inc[l];
        stat_inc[STAT_GAP_BYTES+l]       <= gap_owed[l] != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      stat_amount[STAT_CUT_BYTES+l]       <= 16'(stat_bytes[l]);
      stat_amount[STAT_DELIVERED_BYTES+l] <= 16'(stat_bytes[l]);
      stat_amount[STAT_BURSTS+l]          <= 16'd1;
      stat_amount[STAT_CONTEXT_MISSES+l]  <= 16'd1;
      stat_amount[STAT_GAP_BYTES+l]       <= 16'(gap_pay[l]);
    end
  end

  assign stat.inc    = stat_inc;
  assign stat.amount = stat_amount;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the notice stream-end flags are carried by the payload, and ctx tuser is not checked
  logic [LANES-1:0] unused;

  for (genvar l = 0; l < LANES; l++) begin : g_unused
    assign unused[l] = notice[l].end_of_stream ^ notice[l].abort ^ (^ctx[l].tkeep) ^ ctx[l].tlast
        ^ (^ctx[l].tuser);
  end
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
