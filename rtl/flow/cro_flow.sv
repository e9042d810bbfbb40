module cro_flow
  import cro_pkg::*;
  import cro_flow_pkg::*;
#(
    parameter int REQUESTS = 6,
    parameter int STATS    = 2 + REASONS
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  cfg_t                                  cfg,
           cro_desc_if.pipe                       desc           [   PORTS],
           cro_req_if.pipe                        request        [REQUESTS],
    input  desc_t                                 frag_desc,
           cro_free_if.source                     chain_return,
           cro_lookup_if.flow                     lookup,
           cro_pipe_if.flow                       pipe,
           cro_table_if.table_engine              table_port,
    input  logic                                  tcpst_in_valid,
    input  logic                                  tcpst_out_valid,
    input  tcpst_out_t                            tcpst_out_data,
           cro_wb_if.pipe                         writeback,
           cro_verdict_if.pipe                    verdict        [   PORTS],
           cro_notice_if.pipe                     notice         [   LANES],
           cro_seg_if.pipe                        seg,
           cro_mem_rd_if.client                   table_rd,
           cro_mem_wr_if.client                   table_wr,
           cro_mem_rd_if.client                   handle_rd,
           cro_mem_wr_if.client                   handle_wr,
           cro_event_if.source                    event_out,
           cro_stat_if.source                     stat,
    output logic                                  table_ready,
    output logic                     [ STASH_W:0] stash_used,
    output logic                     [HANDLE_W:0] free_handles,
    output logic                                  age_flush_done
);

  // side band with the record cache
  logic                       lookup_replay;
  lookup_e                    lookup_status;
  lookup_e                    replay_status;
  logic        [CREDIT_W-1:0] lookup_credit;
  fcache_set_t                rehome_set;
  lookup_e                    tcpst_in_lookup;
  logic        [         1:0] tcpst_in_way;
  logic                       tcpst_in_fresh;
  logic                       handle_room;
  logic        [ SPACE_W-1:0] dispatch_space;

  assign pipe.lookup_replay = lookup_replay;
  assign pipe.lookup_status = lookup_status;
  assign replay_status = pipe.replay_status;
  assign lookup_credit = pipe.lookup_credit;
  assign pipe.rehome_set = rehome_set;
  assign tcpst_in_lookup = pipe.tcpst_lookup;
  assign tcpst_in_way = pipe.tcpst_way;
  assign tcpst_in_fresh = pipe.tcpst_fresh;
  assign pipe.handle_room = handle_room;
  assign pipe.dispatch_space = dispatch_space;

  // interface arrays, flattened
  logic     [   PORTS-1:0] desc_valid;
  logic     [   PORTS-1:0] desc_ready;
  desc_t    [   PORTS-1:0] desc_data;
  logic     [   PORTS-1:0] reread_valid;
  logic     [   PORTS-1:0] reread_ready;
  slot_t    [   PORTS-1:0] reread_slot;
  logic     [   PORTS-1:0] reread_rsp_valid;
  desc_t    [   PORTS-1:0] reread_rsp_desc;
  logic     [REQUESTS-1:0] ctl_valid;
  logic     [REQUESTS-1:0] ctl_ready;
  ctl_req_t [REQUESTS-1:0] ctl_data;
  logic     [   PORTS-1:0] verdict_valid;
  logic     [   PORTS-1:0] verdict_ready;
  verdict_t [   PORTS-1:0] verdict_data;
  logic     [   LANES-1:0] notice_valid;
  flow_id_t                notice_flow_id;
  logic                    notice_dir;
  logic                    notice_ctx_valid;
  logic                    notice_end_of_stream;
  logic                    notice_abort;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign desc_valid[p]        = desc[p].valid;
    assign desc[p].ready        = desc_ready[p];
    assign desc_data[p]         = desc[p].desc;
    assign desc[p].reread_valid = reread_valid[p];
    assign desc[p].reread_slot  = reread_slot[p];
    assign reread_ready[p]      = desc[p].reread_ready;
    assign reread_rsp_valid[p]  = desc[p].reread_rsp_valid;
    assign reread_rsp_desc[p]   = desc[p].reread_rsp_desc;
    assign verdict[p].valid     = verdict_valid[p];
    assign verdict[p].verdict   = verdict_data[p];
    assign verdict_ready[p]     = verdict[p].ready;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign notice[l].valid         = notice_valid[l];
    assign notice[l].flow_id       = notice_flow_id;
    assign notice[l].dir           = notice_dir;
    assign notice[l].ctx_valid     = notice_ctx_valid;
    assign notice[l].end_of_stream = notice_end_of_stream;
    assign notice[l].abort         = notice_abort;
  end

  // the fragment slot holds the descriptor of each datagram until its request leaves cro_tcpst,
  // because a parked or replayed request is rebuilt without one; the request's slot names it
  logic  [  FRAG_HELD-1:0] frag_held;
  desc_t [  FRAG_HELD-1:0] frag_held_desc;
  logic                    frag_room;
  logic  [FRAG_HELD_W-1:0] frag_free_index;
  logic                    frag_take;
  logic                    frag_leave;
  logic  [FRAG_HELD_W-1:0] frag_leave_index;

  always_comb begin
    frag_room = 1'b0;
    frag_free_index = '0;
    for (int h = FRAG_HELD - 1; h >= 0; h--) begin
      if (!frag_held[h]) begin
        frag_room = 1'b1;
        frag_free_index = FRAG_HELD_W'(unsigned'(h));
      end
    end
  end

  // drain-done reports go straight to dispatch, the other slots to the arbiter
  logic     [LANES-1:0] done_valid;
  logic     [LANES-1:0] done_ready;
  ctl_req_t [LANES-1:0] done_req;

  for (genvar r = 0; r < REQUESTS; r++) begin : g_request
    localparam bit DRAIN = r >= REQUEST_DRAIN0 && r < REQUEST_DRAIN0 + LANES;
    if (DRAIN) begin : g_done
      assign ctl_valid[r] = 1'b0;
      assign request[r].ready = done_ready[r-REQUEST_DRAIN0];
      assign done_valid[r-REQUEST_DRAIN0] = request[r].valid;
      assign done_req[r-REQUEST_DRAIN0] = request[r].req;
    end else begin : g_lookup
      assign ctl_valid[r] = request[r].valid && (r != REQUEST_FRAG || frag_room);
      assign request[r].ready = ctl_ready[r];
    end
    assign ctl_data[r] = request[r].req;
  end

  assign frag_take = ctl_valid[REQUEST_FRAG] && ctl_ready[REQUEST_FRAG];
  assign frag_leave = tcpst_out_valid && tcpst_out_data.req.source == SOURCE_FRAG;
  assign frag_leave_index = tcpst_out_data.req.slot[FRAG_HELD_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frag_held <= '0;
    end else begin
      if (frag_leave) begin
        frag_held[frag_leave_index] <= 1'b0;
      end
      if (frag_take) begin
        frag_held[frag_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frag_take) begin
      frag_held_desc[frag_free_index] <= frag_desc;
    end
  end

  // returned chains name their first leaf
  node_ptr_t chain_leaf;

  assign chain_return.kind = FREE_NODE;
  assign chain_return.ptr  = block_ptr_t'(chain_leaf);

  // front pipeline: arbiter, two hash stages, hazard check
  logic                     front_advance;
  logic                     admit;
  logic                     took_new;
  logic                     again_valid;
  logic                     again_ready;
  pipe_req_t                again_req;
  req_meta_t                again_meta;
  logic                     arb_valid;
  pipe_req_t                arb_req;
  req_meta_t                arb_meta;
  logic                     h1_valid;
  pipe_req_t                h1_req;
  req_meta_t                h1_meta;
  logic                     h2_valid;
  pipe_req_t                h2_req;
  req_meta_t                h2_meta;
  pipe_req_t                check_req;
  bucket_t                  bucket1;
  bucket_t                  bucket2;
  fcache_set_t              set_index;
  logic                     hazard_take;
  logic                     hazard_parked;
  logic        [  PARK_W:0] may_park;
  logic                     park_room;
  logic        [CREDIT_W:0] in_front;
  logic                     plain_allowed;
  logic                     reserve;
  logic                     lookup_fire;

  // parking
  logic                     parked_replay_valid;
  logic                     parked_replay_ready;
  logic        [PARK_W-1:0] parked_replay_index;
  logic                     parked_plain_valid;
  logic                     parked_plain_ready;
  logic        [PARK_W-1:0] parked_plain_index;
  logic                     token_read;
  logic        [PARK_W-1:0] token_read_index;
  token_t                   token_data;
  logic        [  PARK_W:0] park_free;
  logic                     release_valid;
  logic                     release_ready;
  flow_key_t                release_key;

  // requests reserve miss credit from the arbiter to the cache, so one never waits there
  assign lookup_fire = lookup.valid && lookup.ready;
  assign plain_allowed = {1'b0, lookup_credit} > in_front + (CREDIT_W + 1)'(2'd2);
  // every request that may still park holds a parking slot from its admission on, so the
  // hazard check never waits for one while the requests that free them queue behind it
  assign park_room = park_free > may_park + (PARK_W + 1)'(2'd2);
  assign admit = rst_n && table_ready && plain_allowed && park_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      may_park <= '0;
    end else begin
      may_park <= may_park + (PARK_W + 1)'(took_new) +
          (PARK_W + 1)'(lookup.replay_valid && lookup.replay_ready) -
          (PARK_W + 1)'(hazard_take && !h2_meta.owned);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_front <= '0;
    end else begin
      in_front <= in_front + (CREDIT_W + 1)'(took_new) + (CREDIT_W + 1)'(reserve) -
          (CREDIT_W + 1)'(lookup_fire && !lookup_replay) -
          (CREDIT_W + 1)'(hazard_parked && !h2_meta.replay);
    end
  end

  cro_flow_arb #(
      .SLOTS_IN(REQUESTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .admit      (admit),
      .advance    (front_advance),
      .again_valid(again_valid),
      .again_ready(again_ready),
      .again_req  (again_req),
      .again_meta (again_meta),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc       (desc_data),
      .ctl_valid  (ctl_valid),
      .ctl_ready  (ctl_ready),
      .ctl        (ctl_data),
      .frag_desc  (frag_desc),
      .frag_slot  (slot_t'(frag_free_index)),
      .out_valid  (arb_valid),
      .out_req    (arb_req),
      .out_meta   (arb_meta),
      .took_new   (took_new)
  );

  assign front_advance = !h2_valid || hazard_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
      h2_valid <= 1'b0;
    end else if (front_advance) begin
      h1_valid <= arb_valid;
      h2_valid <= h1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (front_advance) begin
      h1_req  <= arb_req;
      h1_meta <= arb_meta;
      h2_req  <= h1_req;
      h2_meta <= h1_meta;
    end
  end

  cro_flow_hash u_hash (
      .clk    (clk),
      .advance(front_advance),
      .cfg    (cfg),
      .key    (arb_req.key),
      .bucket1(bucket1),
      .bucket2(bucket2),
      .set    (set_index)
  );

  always_comb begin
    check_req         = h2_req;
    check_req.bucket1 = bucket1;
    check_req.bucket2 = bucket2;
    check_req.set     = set_index;
  end

  cro_flow_hazard u_hazard (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (h2_valid),
      .in_req            (check_req),
      .in_meta           (h2_meta),
      .in_take           (hazard_take),
      .in_parked         (hazard_parked),
      .out_valid         (lookup.valid),
      .out_ready         (lookup.ready),
      .out_req           (lookup.req),
      .out_replay        (lookup_replay),
      .out_status        (lookup_status),
      .divert_valid      (lookup.divert_valid),
      .divert_key        (lookup.divert_key),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_key       (release_key),
      .again_replay_valid(parked_replay_valid),
      .again_replay_ready(parked_replay_ready),
      .again_replay_index(parked_replay_index),
      .again_plain_valid (parked_plain_valid),
      .again_plain_ready (parked_plain_ready),
      .again_plain_index (parked_plain_index),
      .token_read        (token_read),
      .token_read_index  (token_read_index),
      .token_data        (token_data),
      .park_free         (park_free)
  );

  cro_flow_represent u_represent (
      .clk                (clk),
      .rst_n              (rst_n),
      .plain_allowed      (plain_allowed),
      .replay_allowed     (park_room),
      .reserve            (reserve),
      .replay_valid       (lookup.replay_valid),
      .replay_ready       (lookup.replay_ready),
      .replay_req         (lookup.replay_req),
      .replay_status      (replay_status),
      .parked_replay_valid(parked_replay_valid),
      .parked_replay_ready(parked_replay_ready),
      .parked_replay_index(parked_replay_index),
      .parked_plain_valid (parked_plain_valid),
      .parked_plain_ready (parked_plain_ready),
      .parked_plain_index (parked_plain_index),
      .token_read         (token_read),
      .token_read_index   (token_read_index),
      .token_data         (token_data),
      .reread_valid       (reread_valid),
      .reread_ready       (reread_ready),
      .reread_slot        (reread_slot),
      .reread_rsp_valid   (reread_rsp_valid),
      .reread_rsp_desc    (reread_rsp_desc),
      .frag_desc          (frag_held_desc),
      .out_valid          (again_valid),
      .out_ready          (again_ready),
      .out_req            (again_req),
      .out_meta           (again_meta)
  );

  // flow ids
  logic                    stack_alloc_valid;
  logic [HANDLE_PTR_W-1:0] stack_alloc_id;
  logic                    dispatch_alloc_take;
  logic                    engine_alloc_take;
  logic                    stack_free_valid;
  logic                    stack_free_ready;
  logic [HANDLE_PTR_W-1:0] stack_free_id;
  // handle_count is at most 2^22, so the upper bits of the count stay zero
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  HANDLE_PTR_W:0] stack_free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  logic                    handles_init;
  logic                    stack_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  cro_free_stack #(
      .PTR_W   (HANDLE_PTR_W),
      .TAG_BASE(0)
  ) u_handles (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_count  ((HANDLE_PTR_W + 1)'(cfg.handle_count)),
      .cfg_base   (cfg.base_handle_stack),
      .init       (handles_init),
      .alloc_valid(stack_alloc_valid),
      .alloc_ready(dispatch_alloc_take || engine_alloc_take),
      .alloc_ptr  (stack_alloc_id),
      .free_valid (stack_free_valid),
      .free_ready (stack_free_ready),
      .free_ptr   (stack_free_id),
      .free_count (stack_free_count),
      .empty      (stack_empty),
      .mem_rd     (handle_rd),
      .mem_wr     (handle_wr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_handles = (HANDLE_W + 1)'(stack_free_count);

  // a flow created again in its cache line takes its handle at dispatch, so the cache
  // creates in place only while a handle is left besides those already promised, with
  // room for one decision in each of its last two stages and one engine allocation
  logic [SPACE_W:0] fresh_pending;
  logic             fresh_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_pending <= '0;
    end else begin
      fresh_pending <= fresh_pending + (SPACE_W + 1)'(tcpst_in_valid && tcpst_in_fresh &&
          tcpst_in_lookup == LOOKUP_CREATED) -
          (SPACE_W + 1)'(fresh_done);
    end
  end

  assign handle_room = stack_free_count >
      (HANDLE_PTR_W + 1)'(fresh_pending) + (HANDLE_PTR_W + 1)'(unsigned'(HANDLE_MARGIN));

  // table engine
  cro_flow_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .table_port  (table_port),
      .rehome_set  (rehome_set),
      .mem_rd      (table_rd),
      .mem_wr      (table_wr),
      .alloc_valid (stack_alloc_valid && !dispatch_alloc_take),
      .alloc_empty (stack_empty),
      .alloc_take  (engine_alloc_take),
      .alloc_id    (stack_alloc_id),
      .handles_init(handles_init),
      .table_ready (table_ready),
      .stash_used  (stash_used)
  );

  // dispatch
  logic                 dispatch_event_valid;
  event_t               dispatch_event;
  logic                 count_created;
  logic                 count_deleted;
  logic   [REASONS-1:0] count_reason;

  cro_flow_dispatch u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .replay_mode         (cfg.replay_mode),
      .tcpst_in_valid      (tcpst_in_valid),
      .tcpst_in_lookup     (tcpst_in_lookup),
      .tcpst_in_way        (tcpst_in_way),
      .tcpst_in_fresh      (tcpst_in_fresh),
      .tcpst_out_valid     (tcpst_out_valid),
      .tcpst_out_data      (tcpst_out_data),
      .space               (dispatch_space),
      .done_valid          (done_valid),
      .done_ready          (done_ready),
      .done_req            (done_req),
      .wb_valid            (writeback.valid),
      .wb_set              (writeback.set),
      .wb_way              (writeback.way),
      .wb_record           (writeback.record),
      .wb_delete           (writeback.delete_flow),
      .wb_key              (writeback.key),
      .release_valid       (release_valid),
      .release_ready       (release_ready),
      .release_key         (release_key),
      .verdict_valid       (verdict_valid),
      .verdict_ready       (verdict_ready),
      .verdict             (verdict_data),
      .notice_valid        (notice_valid),
      .notice_flow_id      (notice_flow_id),
      .notice_dir          (notice_dir),
      .notice_ctx_valid    (notice_ctx_valid),
      .notice_end_of_stream(notice_end_of_stream),
      .notice_abort        (notice_abort),
      .seg_op_valid        (seg.op_valid),
      .seg_op_ready        (seg.op_ready),
      .seg_op              (seg.op),
      .seg_delete_room     (seg.delete_room),
      .seg_data_room       (seg.data_room),
      .seg_res_valid       (seg.res_valid),
      .seg_res             (seg.res),
      .seg_count_valid     (seg.count_valid),
      .seg_count_seg_ptr   (seg.count_seg_ptr),
      .seg_count_cut_count (seg.count_cut_count),
      .seg_handle_valid    (seg.handle_valid),
      .seg_handle_ready    (seg.handle_ready),
      .seg_handle_id       (seg.handle_id),
      .seg_key_tag         (seg.key_tag),
      .seg_key             (seg.key),
      .chain_valid         (chain_return.valid),
      .chain_ready         (chain_return.ready),
      .chain_leaf          (chain_leaf),
      .alloc_valid         (stack_alloc_valid),
      .alloc_empty         (stack_empty),
      .alloc_take          (dispatch_alloc_take),
      .fresh_done          (fresh_done),
      .alloc_id            (stack_alloc_id),
      .free_valid          (stack_free_valid),
      .free_ready          (stack_free_ready),
      .free_id             (stack_free_id),
      .event_valid         (dispatch_event_valid),
      .event_data          (dispatch_event),
      .count_created       (count_created),
      .count_deleted       (count_deleted),
      .count_reason        (count_reason),
      .age_flush_done      (age_flush_done)
  );

  assign event_out.valid      = dispatch_event_valid;
  assign event_out.event_data = dispatch_event;

  // statistics
  for (genvar i = 0; i < STATS; i++) begin : g_stat
    assign stat.amount[i] = 16'd1;
  end
  assign stat.inc = {count_deleted, count_created, count_reason};

endmodule
