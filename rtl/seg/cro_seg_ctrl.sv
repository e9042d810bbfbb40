module cro_seg_ctrl
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES,
    parameter int SEQ_BITS    = SEQ_W,
    parameter int LINES       = 32,
    parameter int READY_DEPTH = 64,
    parameter bit STORES      = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  mem_addr_t                base_seg_array,
           cro_seg_if.seg            seg,
           cro_buf_if.client         pool,
           cro_free_if.source        free,
           cro_drain_if.seg          drain   [LANES],
           cro_track_if.seg          track,
           cro_mem_rd_if.client      array_rd,
           cro_mem_wr_if.client      array_wr,
           cro_event_if.source       event_out,
    // plan table, read by the store engine
    input  logic                     plan_read_valid,
    input  plan_t                    plan_read_plan,
    output plan_head_t               plan_read_head,
    input  logic                     item_read_valid,
    input  item_index_t              item_read_index,
    output plan_item_t               item_read_data,
    input  logic                     issued_valid,
    output logic                     issued_ready,
    input  plan_t                    issued_plan,
    output logic       [PLANS-1:0]   plan_issued,
    output plan_seq_t                plan_oldest,
    // datagram plans for the store engine of each port
    output logic       [PORTS-1:0]   gram_valid,
    input  logic       [PORTS-1:0]   gram_ready,
    output gram_job_t  [PORTS-1:0]   gram_job
);

  // array pipe
  logic                     fill_valid;
  seg_ptr_t                 fill_array;
  seg_array_t               fill_image;
  logic                     fill_ready;
  logic                     fill_done;
  logic                     evict_valid;
  seg_ptr_t                 evict_array;
  logic                     evict_ready;
  logic                     retry_valid;
  seg_req_t                 retry_req;
  logic                     retry_ready;
  logic                     commit_valid;
  seg_commit_t              commit;
  logic                     commit_ready;
  logic                     commit_done;
  logic                     report_valid;
  seg_req_t                 report_req;
  logic                     report_ready;
  logic                     count_valid;
  seg_req_t                 count_req;
  logic                     count_ready;
  logic                     pop_valid;
  seg_req_t                 pop_req;
  logic                     pop_ready;
  logic                     room;
  logic                     push_room;
  logic       [4:0]         push_owed;
  seg_ptr_t   [LINES-1:0]   line_array;
  logic       [LINES-1:0]   line_valid;
  logic                     park_valid;
  seg_req_t                 park_req;
  logic                     evicted_valid;
  seg_array_t               evicted_image;
  logic       [LINES-1:0]   line_busy;
  logic       [LINES-1:0]   pipe_lines;
  seg_ptr_t                 evicted_array;
  logic                     evicted_dirty;
  logic                     evicted_direct;
  logic                     writeback_free;
  logic                     writeback_claim;
  seg_ptr_t                 fill_select;
  logic                     build_valid;
  seg_build_t               build;
  logic                     push_valid;
  logic                     push_lane;
  seg_ptr_t                 push_array;
  logic                     drain_valid;
  logic                     drain_lane;
  drain_t                   drain_out;
  logic                     end_valid;
  logic                     end_lane;
  drain_t                   end_drain;
  logic       [4:0]         end_free;
  logic                     pop_done;
  logic                     pop_done_lane;
  logic                     link_done;
  logic                     link_done_lane;
  seg_ptr_t                 link_done_next;
  logic                     extend_valid;
  logic                     extend_lane;
  flow_id_t                 extend_flow_id;
  logic                     extend_dir;
  seq_t                     extend_stop;
  logic                     extend_end_of_stream;
  logic                     extend_abort;
  logic                     finish_valid;
  logic                     finish_lane;
  flow_id_t                 finish_flow_id;
  logic                     finish_dir;
  logic                     publish_valid;
  plan_seq_t                publish_plan;
  publish_t                 publish;
  plan_t                    publish_read_plan;
  publish_t                 publish_read;
  logic                     free_root_valid;
  node_ptr_t                free_root;
  logic                     free_array_valid;
  seg_ptr_t                 free_array;
  logic       [1:0]         dying_add;
  logic                     dying_cancel;
  logic                     dying_release;
  flow_id_t                 dying_flow_id;

  // plan builder and ring
  logic                     back_room;
  logic                     alloc_valid;
  logic                     alloc_ready;
  plan_t                    alloc_plan;
  plan_seq_t                alloc_seq;
  item_index_t              alloc_first;
  logic                     item_valid;
  plan_item_t               item;
  logic                     head_valid;
  plan_t                    head_plan;
  plan_head_t               head;
  logic                     root_free_valid;
  logic                     root_free_ready;
  plan_seq_t                root_free_plan;
  node_ptr_t                root_free_node;
  logic                     plan_free_valid;
  logic                     plan_free_ready;
  node_ptr_t                plan_free_node;

  // admission
  logic                     ready_room;
  logic                     miss_room;
  logic [5:0]               miss_held;
  logic                     dying_room;
  logic                     free_room;

  assign room = ready_room && miss_room && free_room;

  // Datagram plans have no ready toward the plan ring, so a datagram is admitted only while the
  // queue has room for every datagram in flight.
  logic                    res_datagram;
  logic                    gram_room;
  logic [GRAM_COUNT_W-1:0] gram_open;
  logic [GRAM_COUNT_W-1:0] gram_queued;

  assign gram_room = {1'b0, gram_open} + {1'b0, gram_queued} < (GRAM_COUNT_W + 1)'(unsigned'(GRAM_JOBS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gram_open <= '0;
    end else begin
      gram_open <= gram_open + GRAM_COUNT_W'(seg.op_valid && seg.op_ready &&
                                             seg.op.op == SEG_DATAGRAM)
          - GRAM_COUNT_W'(seg.res_valid && res_datagram);
    end
  end
  assign push_room = ready_room && free_room && miss_room;

  cro_seg_front #(
      .SEGMENTS(SEGMENTS),
      .SEQ_BITS(SEQ_BITS),
      .LINES   (LINES),
      .STORES  (STORES)
  ) u_front (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fill_valid          (fill_valid),
      .fill_array          (fill_array),
      .fill_image          (fill_image),
      .fill_ready          (fill_ready),
      .evict_valid         (evict_valid),
      .evict_array         (evict_array),
      .evict_ready         (evict_ready),
      .retry_valid         (retry_valid),
      .retry_req           (retry_req),
      .retry_ready         (retry_ready),
      .commit_valid        (commit_valid),
      .commit              (commit),
      .commit_ready        (commit_ready),
      .report_valid        (report_valid),
      .report_req          (report_req),
      .report_ready        (report_ready),
      .count_valid         (count_valid),
      .count_req           (count_req),
      .count_ready         (count_ready),
      .pop_valid           (pop_valid),
      .pop_req             (pop_req),
      .pop_ready           (pop_ready),
      .op_valid            (seg.op_valid),
      .op                  (seg.op),
      .op_ready            (seg.op_ready),
      .delete_room         (seg.delete_room),
      .data_room           (seg.data_room),
      .room                (room),
      .back_room           (back_room),
      .gram_room           (gram_room),
      .push_room           (push_room),
      .push_owed           (push_owed),
      .park_room           (miss_room),
      .dying_room          (dying_room),
      .end_free            (end_free),
      .commit_done         (commit_done),
      .fill_done           (fill_done),
      .line_array          (line_array),
      .line_valid          (line_valid),
      .park_valid          (park_valid),
      .park_req            (park_req),
      .evicted_valid       (evicted_valid),
      .evicted_array       (evicted_array),
      .evicted_dirty       (evicted_dirty),
      .evicted_direct      (evicted_direct),
      .evicted_image       (evicted_image),
      .writeback_free      (writeback_free),
      .writeback_claim     (writeback_claim),
      .fill_select         (fill_select),
      .build_valid         (build_valid),
      .build               (build),
      .res_valid           (seg.res_valid),
      .res                 (seg.res),
      .res_datagram        (res_datagram),
      .push_valid          (push_valid),
      .push_lane           (push_lane),
      .push_array          (push_array),
      .drain_valid         (drain_valid),
      .drain_lane          (drain_lane),
      .drain               (drain_out),
      .end_valid           (end_valid),
      .end_lane            (end_lane),
      .end_drain           (end_drain),
      .extend_valid        (extend_valid),
      .extend_lane         (extend_lane),
      .extend_flow_id      (extend_flow_id),
      .extend_dir          (extend_dir),
      .extend_stop         (extend_stop),
      .extend_end_of_stream(extend_end_of_stream),
      .extend_abort        (extend_abort),
      .finish_valid        (finish_valid),
      .finish_lane         (finish_lane),
      .finish_flow_id      (finish_flow_id),
      .finish_dir          (finish_dir),
      .publish_valid       (publish_valid),
      .publish_plan        (publish_plan),
      .publish             (publish),
      .publish_read_plan   (publish_read_plan),
      .publish_read        (publish_read),
      .line_busy           (line_busy),
      .pipe_lines          (pipe_lines),
      .pop_done            (pop_done),
      .pop_done_lane       (pop_done_lane),
      .link_done           (link_done),
      .link_done_lane      (link_done_lane),
      .link_done_next      (link_done_next),
      .free_root_valid     (free_root_valid),
      .free_root           (free_root),
      .free_array_valid    (free_array_valid),
      .free_array          (free_array),
      .dying_add           (dying_add),
      .dying_cancel        (dying_cancel),
      .dying_release       (dying_release),
      .dying_flow_id       (dying_flow_id),
      .track_valid         (track.valid),
      .track_flow_id       (track.flow_id),
      .track_dir           (track.dir),
      .track_blocks        (track.blocks),
      .track_keyed         (track.keyed),
      .track_tag           (seg.key_tag),
      .event_valid         (event_out.valid),
      .event_data          (event_out.event_data)
  );

  // the key of a store's report comes from the operation's wait slot in dispatch
  assign track.key = seg.key;

  // misses
  cro_seg_miss #(
      .LINES(LINES)
  ) u_miss (
      .clk          (clk),
      .rst_n        (rst_n),
      .base         (base_seg_array),
      .park_valid   (park_valid),
      .park_req     (park_req),
      .room         (miss_room),
      .held         (miss_held),
      .commit_new   (commit.new_array && commit.outcome == STORE_DONE),
      .line_array   (line_array),
      .line_valid   (line_valid),
      .line_busy    (line_busy),
      .pipe_lines   (pipe_lines),
      .evict_valid  (evict_valid),
      .evict_array  (evict_array),
      .evict_ready  (evict_ready),
      .evicted_valid(evicted_valid),
      .evicted_array(evicted_array),
      .evicted_dirty(evicted_dirty),
      .evicted_direct(evicted_direct),
      .evicted_image(evicted_image),
      .writeback_free(writeback_free),
      .writeback_claim(writeback_claim),
      .fill_valid   (fill_valid),
      .fill_array   (fill_array),
      .fill_select  (fill_select),
      .fill_image   (fill_image),
      .fill_ready   (fill_ready),
      .fill_done    (fill_done),
      .retry_valid  (retry_valid),
      .retry_req    (retry_req),
      .retry_ready  (retry_ready),
      .mem_rd       (array_rd),
      .mem_wr       (array_wr)
  );

  // plan builder
  cro_seg_back u_back (
      .clk               (clk),
      .rst_n             (rst_n),
      .build_valid       (build_valid),
      .build             (build),
      .held              (miss_held),
      .room              (back_room),
      .reserve_valid     (pool.reserve_valid),
      .reserve_ready     (pool.reserve_ready),
      .reserve_blocks    (pool.reserve_blocks),
      .reserve_nodes     (pool.reserve_nodes),
      .reserve_array     (pool.reserve_array),
      .reserve_quota     (pool.reserve_quota),
      .reserve_dir_blocks(pool.reserve_dir_blocks),
      .reserve_flow_id   (pool.reserve_flow_id),
      .reserve_dir       (pool.reserve_dir),
      .reserve_seq       (pool.reserve_seq),
      .reserve_length    (pool.reserve_length),
      .grant_valid       (pool.grant_valid),
      .grant             (pool.grant),
      .block_pop         (pool.block_pop),
      .block_ptr         (pool.block_ptr),
      .node_pop          (pool.node_pop),
      .node_ptr          (pool.node_ptr),
      .array_pop         (pool.array_pop),
      .array_ptr         (pool.array_ptr),
      .alloc_valid       (alloc_valid),
      .alloc_ready       (alloc_ready),
      .alloc_plan        (alloc_plan),
      .alloc_seq         (alloc_seq),
      .alloc_first       (alloc_first),
      .item_valid        (item_valid),
      .item              (item),
      .head_valid        (head_valid),
      .head_plan         (head_plan),
      .head              (head),
      .root_free_valid   (root_free_valid),
      .root_free_ready   (root_free_ready),
      .root_free_plan    (root_free_plan),
      .root_free_node    (root_free_node),
      .commit_valid      (commit_valid),
      .commit            (commit),
      .commit_ready      (commit_ready),
      .commit_done       (commit_done)
  );

  cro_seg_plan u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_ready      (alloc_ready),
      .alloc_plan       (alloc_plan),
      .alloc_seq        (alloc_seq),
      .alloc_first      (alloc_first),
      .item_valid       (item_valid),
      .item             (item),
      .head_valid       (head_valid),
      .head_plan        (head_plan),
      .head             (head),
      .committed_valid  (commit_done && commit.plan_valid),
      .committed_plan   (commit.plan),
      .root_free_valid  (root_free_valid),
      .root_free_ready  (root_free_ready),
      .root_free_plan   (root_free_plan),
      .root_free_node   (root_free_node),
      .publish_valid    (publish_valid),
      .publish_plan     (publish_plan),
      .publish          (publish),
      .publish_read_plan(publish_read_plan),
      .publish_read     (publish_read),
      .free_valid       (plan_free_valid),
      .free_ready       (plan_free_ready),
      .free_node        (plan_free_node),
      .report_valid     (report_valid),
      .report_ready     (report_ready),
      .report_req       (report_req),
      .plan_read_valid  (plan_read_valid),
      .plan_read_plan   (plan_read_plan),
      .plan_read_head   (plan_read_head),
      .item_read_valid  (item_read_valid),
      .item_read_index  (item_read_index),
      .item_read_data   (item_read_data),
      .issued_valid     (issued_valid),
      .issued_ready     (issued_ready),
      .issued_plan      (issued_plan),
      .plan_issued      (plan_issued),
      .plan_oldest      (plan_oldest),
      .gram_valid       (gram_valid),
      .gram_ready       (gram_ready),
      .gram_job         (gram_job),
      .gram_count       (gram_queued)
  );

  // ready lists and the lanes' drain ports
  logic   [LANES-1:0] lane_pop_valid;
  logic   [LANES-1:0] lane_pop_ready;
  drain_t [LANES-1:0] lane_pop;
  logic   [LANES-1:0] lane_extend_valid;
  flow_id_t [LANES-1:0] lane_extend_flow_id;
  logic   [LANES-1:0] lane_extend_dir;
  seq_t   [LANES-1:0] lane_extend_stop;
  logic   [LANES-1:0] lane_extend_end_of_stream;
  logic   [LANES-1:0] lane_extend_abort;

  cro_seg_ready #(
      .READY_DEPTH(READY_DEPTH)
  ) u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_lane     (push_lane),
      .push_array    (push_array),
      .owed          (push_owed),
      .room          (ready_room),
      .pop_valid     (pop_valid),
      .pop_ready     (pop_ready),
      .pop_req       (pop_req),
      .pop_done      (pop_done),
      .pop_done_lane (pop_done_lane),
      .link_done     (link_done),
      .link_done_lane(link_done_lane),
      .link_done_next(link_done_next),
      .drain_valid   (drain_valid),
      .drain_lane    (drain_lane),
      .drain         (drain_out),
      .end_valid     (end_valid),
      .end_lane      (end_lane),
      .end_drain     (end_drain),
      .end_free      (end_free),
      .extend_valid        (extend_valid),
      .extend_lane         (extend_lane),
      .extend_flow_id      (extend_flow_id),
      .extend_dir          (extend_dir),
      .extend_stop         (extend_stop),
      .extend_end_of_stream(extend_end_of_stream),
      .extend_abort        (extend_abort),
      .lane_extend_valid   (lane_extend_valid),
      .lane_extend_flow_id      (lane_extend_flow_id),
      .lane_extend_dir          (lane_extend_dir),
      .lane_extend_stop         (lane_extend_stop),
      .lane_extend_end_of_stream(lane_extend_end_of_stream),
      .lane_extend_abort        (lane_extend_abort),
      .lane_pop_valid(lane_pop_valid),
      .lane_pop_ready(lane_pop_ready),
      .lane_pop      (lane_pop)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign drain[l].pop_valid            = lane_pop_valid[l];
    assign drain[l].pop                  = lane_pop[l];
    assign lane_pop_ready[l]             = drain[l].pop_ready;
    assign drain[l].extend_valid         = lane_extend_valid[l];
    assign drain[l].extend_flow_id       = lane_extend_flow_id[l];
    assign drain[l].extend_dir           = lane_extend_dir[l];
    assign drain[l].extend_stop          = lane_extend_stop[l];
    assign drain[l].extend_end_of_stream = lane_extend_end_of_stream[l];
    assign drain[l].extend_abort         = lane_extend_abort[l];
    assign drain[l].finish_valid         = finish_valid && finish_lane == 1'(unsigned'(l));
    assign drain[l].finish_flow_id       = finish_flow_id;
    assign drain[l].finish_dir           = finish_dir;
  end

  // cut-through counts from dispatch
  seg_req_t count_in;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic       count_in_ready;
  logic [4:0] count_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  always_comb begin
    count_in           = '0;
    count_in.kind      = REQ_COUNT;
    count_in.array     = seg.count_seg_ptr;
    count_in.cut_count = seg.count_cut_count;
  end

  cro_fifo #(
      .WIDTH($bits(seg_req_t)),
      .DEPTH(16)
  ) u_counts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg.count_valid),
      .in_ready (count_in_ready),
      .in_data  (count_in),
      .out_valid(count_valid),
      .out_ready(count_ready),
      .out_data (count_req),
      .count    (count_count)
  );

  // handles of deleted flows
  cro_seg_dying u_dying (
      .clk          (clk),
      .rst_n        (rst_n),
      .add          (dying_add),
      .cancel       (dying_cancel),
      .release_valid(dying_release),
      .flow_id      (dying_flow_id),
      .room         (dying_room),
      .handle_valid (seg.handle_valid),
      .handle_ready (seg.handle_ready),
      .handle_id    (seg.handle_id)
  );

  // roots and arrays back to the pool
  logic       roots_valid;
  logic       roots_ready;
  node_ptr_t  roots_node;
  logic       arrays_valid;
  logic       arrays_ready;
  seg_ptr_t   arrays_ptr;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic       roots_in_ready;
  logic       arrays_in_ready;
  logic [3:0] roots_count;
  logic [3:0] arrays_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(NODE_PTR_W),
      .DEPTH(8)
  ) u_free_roots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_root_valid),
      .in_ready (roots_in_ready),
      .in_data  (free_root),
      .out_valid(roots_valid),
      .out_ready(roots_ready),
      .out_data (roots_node),
      .count    (roots_count)
  );

  cro_fifo #(
      .WIDTH(SEG_PTR_W),
      .DEPTH(8)
  ) u_free_arrays (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_array_valid),
      .in_ready (arrays_in_ready),
      .in_data  (free_array),
      .out_valid(arrays_valid),
      .out_ready(arrays_ready),
      .out_data (arrays_ptr),
      .count    (arrays_count)
  );

  // stages 1 to 4 and the request taken may each still free one root and one array
  assign free_room = roots_count <= 4'd3 && arrays_count <= 4'd3;

  // a free offered and not taken keeps its source, because a free must not change while it waits
  typedef enum logic [1:0] {
    FREE_FROM_ROOTS,
    FREE_FROM_PLAN,
    FREE_FROM_ARRAYS
  } free_source_e;

  free_source_e free_source;
  free_source_e held_source;
  logic         free_held;

  always_comb begin
    if (free_held) begin
      free_source = held_source;
    end else if (roots_valid) begin
      free_source = FREE_FROM_ROOTS;
    end else if (plan_free_valid) begin
      free_source = FREE_FROM_PLAN;
    end else begin
      free_source = FREE_FROM_ARRAYS;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_held   <= 1'b0;
      held_source <= FREE_FROM_ROOTS;
    end else begin
      free_held   <= free.valid && !free.ready;
      held_source <= free_source;
    end
  end

  always_comb begin
    free.valid      = 1'b0;
    free.kind       = FREE_NODE;
    free.ptr        = '0;
    roots_ready     = 1'b0;
    arrays_ready    = 1'b0;
    plan_free_ready = 1'b0;
    case (free_source)
      FREE_FROM_ROOTS: begin
        free.valid  = roots_valid;
        free.ptr    = block_ptr_t'(roots_node);
        roots_ready = free.ready;
      end
      FREE_FROM_PLAN: begin
        free.valid      = plan_free_valid;
        free.ptr        = block_ptr_t'(plan_free_node);
        plan_free_ready = free.ready;
      end
      FREE_FROM_ARRAYS: begin
        free.valid   = arrays_valid;
        free.kind    = FREE_ARRAY;
        free.ptr     = block_ptr_t'(arrays_ptr);
        arrays_ready = free.ready;
      end
      default: begin
      end
    endcase
  end

endmodule
