module cro_flow_dispatch
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            replay_mode,
    // what the cache handed tcpst, and what tcpst returns
    input  logic                            tcpst_in_valid,
    input  lookup_e                         tcpst_in_lookup,
    input  logic         [             1:0] tcpst_in_way,
    input  logic                            tcpst_in_fresh,
    input  logic                            tcpst_out_valid,
    input  tcpst_out_t                      tcpst_out_data,
    output logic         [     SPACE_W-1:0] space,
    // drain-done reports of the lanes, which need no record
    input  logic         [       LANES-1:0] done_valid,
    output logic         [       LANES-1:0] done_ready,
    input  ctl_req_t     [       LANES-1:0] done_req,
    // record write-back into the cache line
    output logic                            wb_valid,
    output fcache_set_t                     wb_set,
    output logic         [             1:0] wb_way,
    output flow_record_t                    wb_record,
    output logic                            wb_delete,
    output flow_key_t                       wb_key,
    // end of the flow's hazard
    output logic                            release_valid,
    input  logic                            release_ready,
    output flow_key_t                       release_key,
    // verdicts and notices
    output logic         [       PORTS-1:0] verdict_valid,
    input  logic         [       PORTS-1:0] verdict_ready,
    output verdict_t     [       PORTS-1:0] verdict,
    output logic         [       LANES-1:0] notice_valid,
    output flow_id_t                        notice_flow_id,
    output logic                            notice_dir,
    output logic                            notice_ctx_valid,
    output logic                            notice_end_of_stream,
    output logic                            notice_abort,
    // segment store
    output logic                            seg_op_valid,
    input  logic                            seg_op_ready,
    output seg_op_t                         seg_op,
    input  logic                            seg_delete_room,
    input  logic                            seg_data_room,
    input  logic                            seg_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_res_t                        seg_res,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            seg_count_valid,
    output seg_ptr_t                        seg_count_seg_ptr,
    output logic         [            31:0] seg_count_cut_count,
    input  logic                            seg_handle_valid,
    output logic                            seg_handle_ready,
    input  flow_id_t                        seg_handle_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_tag_t                        seg_key_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output flow_key_t                       seg_key,
    // chains of reassembled datagrams that are not stored go back to fragment reassembly
    output logic                            chain_valid,
    input  logic                            chain_ready,
    output node_ptr_t                       chain_leaf,
    // flow ids
    input  logic                            alloc_valid,
    input  logic                            alloc_empty,
    output logic                            alloc_take,
    output logic                            fresh_done,
    input  logic         [HANDLE_PTR_W-1:0] alloc_id,
    output logic                            free_valid,
    input  logic                            free_ready,
    output logic         [HANDLE_PTR_W-1:0] free_id,
    // events and counts
    output logic                            event_valid,
    output event_t                          event_data,
    output logic                            count_created,
    output logic                            count_deleted,
    output logic         [     REASONS-1:0] count_reason,
    output logic                            age_flush_done
);

  typedef struct packed {
    tcpst_out_t out;
    lookup_e    lookup;
    logic       fresh;
    logic [1:0] way;
  } item_t;

  localparam int ITEM_W = $bits(item_t);

  // items whose segment operation is out wait here for the result
  localparam int WAITS = 8;
  localparam int WAIT_W = $clog2(WAITS);

  lookup_e                                side_lookup      [TCPST_LATENCY];
  logic         [              1:0]       side_way         [TCPST_LATENCY];
  logic         [TCPST_LATENCY-1:0]       side_fresh;
  logic         [      SPACE_W-1:0]       occupancy;
  logic                                   head_valid;
  item_t                                  head;
  logic                                   drain_valid;
  item_t                                  drain_head;
  item_t                                  push_item;
  logic                                   push_drain;
  logic                                   pop_head;
  logic                                   pop_drain;

  logic         [        WAITS-1:0]       wait_used;
  logic         [        WAITS-1:0]       wait_sent;
  logic         [        WAITS-1:0]       wait_done;
  item_t                                  wait_item        [        WAITS];
  seg_res_t                               wait_res         [        WAITS];
  logic         [        WAITS-1:0]       wait_window_refused;
  logic         [        WAITS-1:0]       wait_old_refused;
  logic         [        WAITS-1:0]       wait_whole;
  logic         [        WAITS-1:0]       wait_delete;
  logic         [        WAITS-1:0]       wait_data;
  logic         [        WAITS-1:0]       wait_drain;
  logic         [        WAITS-1:0]       wait_offer;
  logic         [        WAITS-1:0]       wait_ready;
  logic         [        WAITS-1:0]       wait_handle;
  logic         [        WAITS-1:0]       wait_id_valid;
  flow_id_t                               wait_id          [        WAITS];
  logic         [        WAITS-1:0]       wait_id_need;
  logic                                   id_take;
  logic         [       WAIT_W-1:0]       id_index;
  logic                                   cur_id_valid;
  logic                                   new_id;
  logic         [        WAITS-1:0]       deletes_out;
  logic                                   free_one;
  logic                                   free_two;
  logic         [       WAIT_W-1:0]       free_index;
  logic                                   enter;
  logic                                   enter_drain;
  item_t                                  enter_item;
  logic                                   offer_any;
  logic         [       WAIT_W-1:0]       offer_pick;
  logic         [       WAIT_W-1:0]       op_index;
  /* verilator lint_off UNUSEDSIGNAL */
  tcpst_out_t                             op_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   wait_any;
  logic         [       WAIT_W-1:0]       wait_index;
  logic                                   from_wait;
  item_t                                  cur;
  /* verilator lint_off UNUSEDSIGNAL */
  seg_res_t                               cur_res;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   cur_valid;
  logic                                   cur_has_res;
  logic         [        LANES-1:0][31:0] lane_notices;
  logic                                   packet;
  logic                                   cur_drain;
  logic                                   port_packet;
  logic                                   holds_line;
  logic                                   need_seg;
  logic                                   need_alloc;
  logic                                   need_free;
  logic                                   need_chain;
  logic                                   no_handle;
  logic                                   handles_out;
  logic                                   raise_event;
  logic                                   reuse;
  logic                                   fire;
  logic                                   fire_head;
  logic                                   record_dir;
  flow_id_t                               new_flow_id;
  flow_record_t                           record;
  dir_state_t                             dir_state;
  logic                                   gap_owed;
  logic                                   cut_gap;
  action_e                                action;
  reason_e                                reason;
  logic         [        PORTS-1:0]       verdict_hold;
  logic         [        PORTS-1:0]       verdict_load;
  verdict_t                               next_verdict;
  logic                                   free_fifo_ready;
  logic                                   chain_fifo_ready;
  flow_id_t                               old_flow_id;
  flow_id_t                               next_flow_id;

  // side information delayed by the tcpst latency
  always_ff @(posedge clk) begin
    side_lookup[0] <= tcpst_in_lookup;
    side_way[0]    <= tcpst_in_way;
    side_fresh     <= {side_fresh[TCPST_LATENCY-2:0], tcpst_in_fresh};
    for (int i = 1; i < TCPST_LATENCY; i++) begin
      side_lookup[i] <= side_lookup[i-1];
      side_way[i]    <= side_way[i-1];
    end
  end

  assign push_item = '{
          out: tcpst_out_data,
          lookup: side_lookup[TCPST_LATENCY-1],
          fresh: side_fresh[TCPST_LATENCY-1],
          way: side_way[TCPST_LATENCY-1]
      };

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                queue_in_ready;
  logic                                drains_in_ready;
  logic [$clog2(DISPATCH_DEPTH+1)-1:0] drains_count;
  logic [                         2:0] free_count_fifo;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // Drain-done reports skip the lookup and queue apart from the other results, so that none
  // waits behind a deletion that waits for room in cro_seg. They are not ordered with their
  // flow's packets, and in the lookup all of them would share the hazard entry of key 0.
  logic [LANES-1:0] done_grant;
  logic             done_index;
  ctl_req_t         drain_ctl;

  cro_arb_rr #(
      .N(LANES)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_valid),
      .advance    (push_drain),
      .grant      (done_grant),
      .grant_index(done_index)
  );

  assign push_drain = drains_in_ready && done_valid != '0;
  assign done_ready = push_drain ? done_grant : '0;

  always_comb begin
    drain_head            = '0;
    drain_head.out.req    = build_req(SOURCE_DRAIN, 1'b0, '0, '0, drain_ctl);
    drain_head.out.seg_op = SEG_DRAIN_END;
    drain_head.out.dir    = drain_ctl.dir;
    drain_head.out.seq    = drain_ctl.seq;
    drain_head.lookup     = LOOKUP_ABSENT;
  end

  // The main queue is a RAM fifo behind two front registers, and the head is always in front. The
  // fifo is popped only while a front register is free at the start of the cycle, because its read
  // enable drives every macro of the RAM and must not wait for the completion. A result that finds
  // the fifo empty goes straight to a free front register.
  item_t                                front       [2];
  logic                                 front_head;
  logic  [                         1:0] front_count;
  logic                                 front_room;
  logic                                 front_fill;
  logic                                 direct;
  logic                                 queue_valid;
  logic                                 queue_pop;
  item_t                                queue_item;
  logic  [$clog2(DISPATCH_DEPTH+1)-1:0] queue_count;

  assign front_room = front_count != 2'd2;
  assign direct     = tcpst_out_valid && front_room && queue_count == '0;
  assign queue_pop  = queue_valid && front_room;
  assign front_fill = direct || queue_pop;

  cro_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tcpst_out_valid && !direct),
      .in_ready (queue_in_ready),
      .in_data  (push_item),
      .out_valid(queue_valid),
      .out_ready(front_room),
      .out_data (queue_item),
      .count    (queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_head  <= 1'b0;
      front_count <= '0;
    end else begin
      front_head  <= front_head ^ pop_head;
      front_count <= front_count + 2'(front_fill) - 2'(pop_head);
    end
  end

  always_ff @(posedge clk) begin
    if (front_fill) begin
      front[front_head^front_count[0]] <= direct ? push_item : queue_item;
    end
  end

  assign head_valid = front_count != '0;
  assign head       = front[front_head];

  cro_fifo #(
      .WIDTH(CTL_REQ_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_drains (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_drain),
      .in_ready (drains_in_ready),
      .in_data  (done_req[done_index]),
      .out_valid(drain_valid),
      .out_ready(pop_drain),
      .out_data (drain_ctl),
      .count    (drains_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + SPACE_W'(tcpst_in_valid) - SPACE_W'(pop_head);
    end
  end

  assign space = SPACE_W'(unsigned'(DISPATCH_DEPTH)) - occupancy;

  // An item with a segment operation moves into a wait slot, is offered to cro_seg from there and
  // waits for the result. The last free slot is kept for a drain-done report.
  assign need_seg = head.out.seg_op != SEG_NONE;

  // one free slot and two free slots found by a tree of pairs, not by a count, because they
  // drive the pop of the dispatch queue
  always_comb begin
    logic [WAITS-1:0] one_free;
    logic [WAITS-1:0] two_free;
    one_free   = ~wait_used;
    two_free   = '0;
    free_index = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (!wait_used[w]) begin
        free_index = WAIT_W'(unsigned'(w));
      end
    end
    for (int span = 1; span < WAITS; span = span * 2) begin
      for (int w = 0; w < WAITS; w += 2 * span) begin
        two_free[w] = two_free[w] || two_free[w+span] || (one_free[w] && one_free[w+span]);
        one_free[w] = one_free[w] || one_free[w+span];
      end
    end
    free_one = one_free[0];
    free_two = two_free[0];
  end

  assign enter_drain = drain_valid && free_one;
  assign enter = enter_drain || (head_valid && need_seg && free_two);
  assign enter_item = enter_drain ? drain_head : head;
  assign pop_drain = enter_drain;

  // A deletion or valid rst is offered only while cro_seg has room for its stream ends and, for a
  // deletion, while at most one other deletion is unanswered. A data operation is offered only
  // while cro_seg has room for its stream end. cro_seg then takes each without waiting for a
  // drain-done report. Drain-done reports go first.
  for (genvar w = 0; w < WAITS; w++) begin : g_offer
    assign wait_whole[w]  = wait_item[w].out.seg_op inside {SEG_DELETE, SEG_FLUSH_ALL};
    assign wait_delete[w] = wait_item[w].out.seg_op == SEG_DELETE;
    assign wait_data[w]   = wait_item[w].out.seg_op inside {SEG_DATA, SEG_DATAGRAM};
    assign wait_drain[w]  = wait_item[w].out.req.source == SOURCE_DRAIN;
    assign deletes_out[w] = wait_used[w] && wait_sent[w] && !wait_done[w] && wait_delete[w];
  end

  always_comb begin
    logic few_deletes;
    few_deletes = (deletes_out & (deletes_out - 1'b1)) == '0;
    for (int w = 0; w < WAITS; w++) begin
      wait_offer[w] = wait_used[w] && !wait_sent[w] && !wait_id_need[w] &&
          (!wait_whole[w] || (seg_delete_room && (!wait_delete[w] || few_deletes))) &&
          (!wait_data[w] || seg_data_room);
    end
    offer_any  = wait_offer != '0;
    offer_pick = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_offer[w]) begin
        offer_pick = WAIT_W'(unsigned'(w));
      end
    end
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_offer[w] && wait_drain[w]) begin
        offer_pick = WAIT_W'(unsigned'(w));
      end
    end
  end

  // An offered operation keeps its slot and notice number while it waits, though other items may
  // send notices meanwhile. The flow has no other item here, so its own order with the lane is
  // kept.
  logic              offer_held;
  logic [WAIT_W-1:0] offer_index;
  logic [      31:0] offer_cut_count;
  logic [      31:0] offer_peer_cut_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= seg_op_valid && !seg_op_ready;
    end
    offer_index          <= op_index;
    offer_cut_count      <= seg_op.cut_count;
    offer_peer_cut_count <= seg_op.peer_cut_count;
  end

  assign op_index = offer_held ? offer_index : offer_pick;
  assign op_out = wait_item[op_index].out;
  assign seg_op_valid = offer_held || offer_any;

  // A result that needs a handle the stack cannot give now is passed over, so no other item waits
  // behind it. A recreate whose old flow still holds its handle waits in its slot for one.
  for (genvar w = 0; w < WAITS; w++) begin : g_handle
    logic fresh_line;
    logic recreate;
    assign recreate = wait_item[w].out.recreate;
    assign fresh_line = wait_item[w].fresh &&
        wait_item[w].lookup inside {LOOKUP_FOUND, LOOKUP_CREATED};
    assign wait_handle[w] = !alloc_valid && (recreate || fresh_line) && !wait_id_valid[w] &&
        !(recreate && alloc_empty && !wait_res[w].hold_handle) &&
        !(recreate && wait_item[w].out.seg_op == SEG_DATAGRAM);
    assign wait_ready[w] = wait_used[w] && wait_done[w] && !wait_handle[w];
  end

  always_comb begin
    wait_any   = 1'b0;
    wait_index = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_ready[w]) begin
        wait_any   = 1'b1;
        wait_index = WAIT_W'(unsigned'(w));
      end
    end
  end

  // the item completed this cycle: a waiting one with its result, else the head
  assign from_wait    = wait_any;
  assign cur          = from_wait ? wait_item[wait_index] : head;
  assign cur_res      = wait_res[wait_index];
  assign cur_has_res  = from_wait;
  assign cur_valid    = from_wait || (head_valid && !need_seg);

  // what the item needs
  assign packet       = is_port(cur.out.req.source) || cur.out.req.source == SOURCE_FRAG;
  assign cur_drain    = cur.out.req.source == SOURCE_DRAIN;
  assign port_packet  = is_port(cur.out.req.source);
  assign holds_line   = cur.lookup == LOOKUP_FOUND || cur.lookup == LOOKUP_CREATED;
  // a fresh refusal was made for want of a handle
  assign no_handle    = cur.fresh && cur.lookup == LOOKUP_REFUSED;

  // What an item needs before it completes. The head is judged with the same function and no
  // result, so its terms fold to what they can be before a segment operation.
  typedef struct packed {
    logic reuse;
    logic alloc;
    logic free;
    logic chain;
    logic ready;
  } needs_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic needs_t needs_of(item_t item, logic has_res, seg_res_t res, logic has_id,
                                      logic handle_valid, logic handle_empty,
                                      logic [PORTS-1:0] verdict_busy, logic free_room,
                                      logic chain_room);
    needs_t needs;
    logic   hold;

    // a recreated flow takes the next generation of its own handle when the stack is empty,
    // unless the old flow's arrays still hold it
    hold        = has_res && res.hold_handle;
    needs.reuse = item.out.recreate && ((!handle_valid && handle_empty && !hold) ||
        (has_res && item.out.seg_op == SEG_DATAGRAM));
    needs.alloc = (item.out.recreate || (item.fresh &&
        item.lookup inside {LOOKUP_FOUND, LOOKUP_CREATED})) && !needs.reuse && !has_id;
    needs.free = item.out.delete_flow && !needs.reuse && !hold;

    // a datagram's chain is returned unless cro_seg stored it
    needs.chain = item.out.req.source == SOURCE_FRAG && item.out.req.ctl.detail[NODE_PTR_W] &&
        !(has_res && res.action == ACTION_STORE);

    needs.ready = (!needs.alloc || handle_valid) && (!needs.free || free_room) &&
        (!needs.chain || chain_room) &&
        !(is_port(item.out.req.source) && verdict_busy[item.out.req.port]);
    return needs;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  needs_t cur_needs;
  /* verilator lint_off UNUSEDSIGNAL */
  needs_t head_needs;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_needs = needs_of(cur, cur_has_res, cur_res, cur_id_valid, alloc_valid, alloc_empty,
                              verdict_hold, free_fifo_ready, chain_fifo_ready);
  assign head_needs = needs_of(head, 1'b0, '0, 1'b0, alloc_valid, alloc_empty, verdict_hold,
                               free_fifo_ready, chain_fifo_ready);

  assign reuse        = cur_needs.reuse;
  assign need_alloc   = cur_needs.alloc;
  assign need_free    = cur_needs.free;
  assign need_chain   = cur_needs.chain;
  assign record_dir   = cur.out.dir;
  assign old_flow_id  = cur.out.record.fields.flow_id;
  assign next_flow_id = '{gen: old_flow_id.gen + gen_t'(1'b1), handle: old_flow_id.handle};
  assign cur_id_valid = from_wait && wait_id_valid[wait_index];
  assign new_id       = need_alloc || reuse || cur_id_valid;
  assign new_flow_id  = cur_id_valid ? wait_id[wait_index] : reuse ? next_flow_id :
      flow_id_t'(alloc_id);

  // A direction without a segment array keeps an owed gap marker in bit 0 of its array pointer,
  // because the record has a single spare bit and the pointer means nothing there.
  function automatic logic owes_gap(logic seg_valid, logic pointer_low);
    return !seg_valid && pointer_low;
  endfunction

  // the segment result decides what happens to stored payload
  always_comb begin
    action = cur.out.action;
    reason = cur.out.reason;
    if (cur_has_res && cur.out.seg_op inside {SEG_DATA, SEG_DATAGRAM}) begin
      action = cur_res.action;
      if (reason == REASON_NONE) begin
        reason = cur_res.reason;
      end
    end
  end

  always_comb begin
    record    = cur.out.record;
    dir_state = record_dir ? record.fields.dir1 : record.fields.dir0;
    gap_owed  = owes_gap(dir_state.seg_valid, dir_state.seg_ptr[0]);
    cut_gap   = 1'b0;

    // An owed gap goes on the first beat of the next payload cut through here, or to cro_seg with
    // the next store. A store's result says whether the direction still owes it.
    if (packet && !cur_has_res && cur.out.action == ACTION_CUT && cur.out.length != '0) begin
      cut_gap  = gap_owed;
      gap_owed = 1'b0;
    end
    if (cur_has_res && cur.out.seg_op inside {SEG_DATA, SEG_DATAGRAM}) begin
      cut_gap  = cur_res.action == ACTION_CUT && cur_res.gap && cur.out.length != '0;
      gap_owed = cur_res.action != ACTION_CUT && !cur_res.seg_valid && cur_res.gap;
    end else if (cur_has_res && cur.out.seg_op != SEG_DELETE && !cur_res.seg_valid &&
                 cur_res.gap) begin
      // an array returned with only a gap marker owed hands the marker to the record
      gap_owed = 1'b1;
    end
    if (cur_has_res && cur.out.seg_op != SEG_DELETE) begin
      dir_state.seg_ptr   = cur_res.seg_ptr;
      dir_state.seg_valid = cur_res.seg_valid;
      dir_state.next_seq  = cur_res.next_seq;
      // a held fin passed by the in-order point ends the direction as a cut fin does
      if (cur_res.fin_reached) begin
        dir_state.state = TCP_CLOSED;
      end
    end
    if (!dir_state.seg_valid) begin
      dir_state.seg_ptr = seg_ptr_t'(gap_owed);
    end

    // A store that cro_seg answers as old or out of window must not keep its flow alive, so the
    // fields that only an accepted packet changes go back to what the request found. Only the
    // refusal for a held fin also leaves the lane unbound, because an old packet binds it as
    // cro_tcpst does. Both are decoded when the result arrives, to keep them off the completion
    // path.
    if (cur_has_res && (wait_window_refused[wait_index] || wait_old_refused[wait_index])) begin
      record.fields.last_seen = cur.out.prior.last_seen;
      dir_state.ts_recent     = cur.out.prior.ts_recent;
      dir_state.fin_seen      = cur.out.prior.fin_seen;
    end
    if (cur_has_res && wait_window_refused[wait_index]) begin
      dir_state.lane       = cur.out.prior.lane;
      dir_state.lane_valid = cur.out.prior.lane_valid;
    end

    if (new_id) begin
      record.fields.flow_id = new_flow_id;
    end

    // The lane saves a context or replay bytes once the direction has had a burst. A cut or an
    // in-order store has its burst ahead of any later payload of the direction, and so does an
    // array that cro_seg reports with a drain, whichever request reached its stored bytes. A
    // store beyond the in-order point waits for that. The action is the segment result's, so a
    // store that cro_seg refused leaves the flag as it was.
    if (holds_line && record.fields.valid && (action == ACTION_CUT ||
        (action == ACTION_STORE && cur.out.pkt_class != CLASS_FUTURE) ||
        (cur_has_res && cur_res.stream_begun &&
         cur.out.seg_op inside {SEG_DATA, SEG_DATAGRAM, SEG_FLUSH}))) begin
      dir_state.ctx_valid  = 1'b1;
      dir_state.ctx_replay = replay_mode;
    end
    if (record_dir) begin
      record.fields.dir1 = dir_state;
    end else begin
      record.fields.dir0 = dir_state;
    end
  end

  // the verdict register of the port must be free
  assign verdict_hold = verdict_valid & ~verdict_ready;
  assign fire = cur_valid && cur_needs.ready && (release_ready || cur_drain);
  assign pop_head = (fire_head && !from_wait) || (enter && !enter_drain);

  // The head fires only when no waiting item does, so its pop is decided from the head alone
  // rather than through the choice of item.
  assign fire_head = head_valid && !need_seg && head_needs.ready && release_ready;

  assign release_valid = fire && !cur_drain;
  assign release_key = cur.out.req.key;
  assign alloc_take = (fire && need_alloc) || id_take;
  assign fresh_done = (fire && cur.fresh && holds_line && !cur_id_valid) || id_take;

  // A datagram stored under a flow created in its cache line takes its flow ID from the stack
  // before its store is offered, because the segment operation names the flow. Only a cycle
  // without a completion takes one, so the stack and the count of promised handles see one
  // change at a time.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic early_id(item_t item);
    return item.out.seg_op == SEG_DATAGRAM && item.fresh && !item.out.recreate &&
        item.lookup inside {LOOKUP_FOUND, LOOKUP_CREATED};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int w = 0; w < WAITS; w++) begin
      wait_id_need[w] = wait_used[w] && !wait_id_valid[w] && early_id(wait_item[w]);
    end
    id_index = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_id_need[w]) begin
        id_index = WAIT_W'(unsigned'(w));
      end
    end
  end

  assign id_take = alloc_valid && !fire && wait_id_need != '0;

  // wait slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_used     <= '0;
      wait_sent     <= '0;
      wait_done     <= '0;
      wait_id_valid <= '0;
    end else begin
      if (enter) begin
        wait_used[free_index]     <= 1'b1;
        wait_sent[free_index]     <= 1'b0;
        wait_done[free_index]     <= 1'b0;
        wait_id_valid[free_index] <= 1'b0;
      end
      if (id_take) begin
        wait_id_valid[id_index] <= 1'b1;
      end
      if (seg_op_valid && seg_op_ready) begin
        wait_sent[op_index] <= 1'b1;
      end
      if (seg_res_valid) begin
        wait_done[seg_res.tag[WAIT_W-1:0]] <= 1'b1;
      end
      if (fire && from_wait) begin
        wait_used[wait_index]     <= 1'b0;
        wait_done[wait_index]     <= 1'b0;
        wait_id_valid[wait_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enter) begin
      wait_item[free_index] <= enter_item;
    end
    if (seg_res_valid) begin
      wait_res[seg_res.tag[WAIT_W-1:0]] <= seg_res;
      wait_window_refused[seg_res.tag[WAIT_W-1:0]] <= seg_res.reason == REASON_OUT_OF_WINDOW &&
          wait_item[seg_res.tag[WAIT_W-1:0]].out.seg_op inside {SEG_DATA, SEG_DATAGRAM};
      wait_old_refused[seg_res.tag[WAIT_W-1:0]] <= seg_res.reason == REASON_OLD_DATA &&
          wait_item[seg_res.tag[WAIT_W-1:0]].out.seg_op inside {SEG_DATA, SEG_DATAGRAM};
    end
    if (id_take) begin
      wait_id[id_index] <= flow_id_t'(alloc_id);
    end
  end

  // A deletion or valid rst takes both directions as they were before the request, because a
  // recreate returns the new record.
  logic     whole_flow;
  seg_dir_t sender;
  seg_dir_t peer;

  assign whole_flow = op_out.seg_op inside {SEG_DELETE, SEG_FLUSH_ALL};
  assign sender = op_out.dir ? op_out.seg_dir1 : op_out.seg_dir0;
  assign peer = op_out.dir ? op_out.seg_dir0 : op_out.seg_dir1;

  always_comb begin
    seg_op = '0;
    seg_op.op = op_out.seg_op;
    seg_op.tag = seg_tag_t'(op_index);
    seg_op.flow_id        = op_out.req.source == SOURCE_DRAIN ? op_out.req.ctl.flow_id :
        op_out.record.fields.flow_id;
    // A recreated flow whose datagram is stored takes the next generation of its own handle,
    // because the store leaves before a new flow ID could be taken from the stack.
    if (op_out.recreate && op_out.seg_op == SEG_DATAGRAM) begin
      seg_op.flow_id.gen = op_out.record.fields.flow_id.gen + gen_t'(1'b1);
    end
    if (wait_id_valid[op_index]) begin
      seg_op.flow_id = wait_id[op_index];
    end
    seg_op.dir = op_out.dir;
    seg_op.port = op_out.req.port;
    seg_op.slot = op_out.req.slot;
    seg_op.lane = op_out.lane;
    seg_op.seg_ptr        = op_out.dir ? op_out.record.fields.dir1.seg_ptr :
                                              op_out.record.fields.dir0.seg_ptr;
    seg_op.seg_valid      = op_out.dir ? op_out.record.fields.dir1.seg_valid :
                                              op_out.record.fields.dir0.seg_valid;
    seg_op.next_seq       = op_out.dir ? op_out.record.fields.dir1.next_seq :
                                              op_out.record.fields.dir0.next_seq;
    seg_op.isn = op_out.dir ? op_out.record.fields.dir1.isn : op_out.record.fields.dir0.isn;
    seg_op.peer_seg_ptr   = op_out.dir ? op_out.record.fields.dir0.seg_ptr :
                                              op_out.record.fields.dir1.seg_ptr;
    seg_op.peer_seg_valid = op_out.dir ? op_out.record.fields.dir0.seg_valid :
                                              op_out.record.fields.dir1.seg_valid;
    seg_op.seq = op_out.seq;
    seg_op.length = op_out.length;
    seg_op.fin = op_out.req.desc.flags.fin && (is_port(op_out.req.source) ||
        op_out.req.source == SOURCE_FRAG);
    seg_op.policy = op_out.req.desc.policy;
    seg_op.ctx_valid      = (op_out.dir ? op_out.record.fields.dir1.ctx_valid :
                                               op_out.record.fields.dir0.ctx_valid) &&
        ((op_out.dir ? op_out.record.fields.dir1.ctx_replay :
                            op_out.record.fields.dir0.ctx_replay) == replay_mode);
    seg_op.cut_count = offer_held ? offer_cut_count : lane_notices[op_out.lane];
    seg_op.detail = op_out.req.ctl.detail;
    seg_op.gap = op_out.seg_op inside {SEG_DATA, SEG_DATAGRAM} &&
        owes_gap(seg_op.seg_valid, seg_op.seg_ptr[0]);
    if (whole_flow) begin
      seg_op.lane           = sender.lane;
      seg_op.seg_ptr        = sender.seg_ptr;
      seg_op.seg_valid      = sender.seg_valid;
      seg_op.next_seq       = sender.next_seq;
      seg_op.isn            = sender.isn;
      seg_op.ctx_valid      = sender.ctx_valid && sender.ctx_replay == replay_mode;
      seg_op.open           = sender.open;
      seg_op.cut_count      = offer_held ? offer_cut_count : lane_notices[sender.lane];
      seg_op.peer_seg_ptr   = peer.seg_ptr;
      seg_op.peer_seg_valid = peer.seg_valid;
      seg_op.peer_next_seq  = peer.next_seq;
      seg_op.peer_isn       = peer.isn;
      seg_op.peer_lane      = peer.lane;
      seg_op.peer_ctx_valid = peer.ctx_valid && peer.ctx_replay == replay_mode;
      seg_op.peer_open      = peer.open;
      seg_op.peer_cut_count = offer_held ? offer_peer_cut_count : lane_notices[peer.lane];
    end
  end

  // key of a waiting operation, for the block-count report of its store
  assign seg_key = wait_item[seg_key_tag[WAIT_W-1:0]].out.req.key;

  // write-back of the line
  assign wb_valid  = fire && holds_line;
  assign wb_set    = cur.out.req.set;
  assign wb_way    = cur.way;
  assign wb_record = record;
  assign wb_delete = cur.out.delete_flow && !cur.out.recreate;
  assign wb_key    = cur.out.req.key;

  // verdicts
  always_comb begin
    next_verdict               = '0;
    next_verdict.slot          = cur.out.req.slot;
    next_verdict.flow_valid    = record.fields.valid;
    next_verdict.flow_id       = record.fields.valid ? record.fields.flow_id : '0;
    next_verdict.dir           = record.fields.valid && cur.out.dir;
    next_verdict.reason        = reason;
    next_verdict.action        = action;
    next_verdict.lane          = cur.out.lane;
    next_verdict.offset        = cur.out.offset;
    next_verdict.trim          = action == ACTION_NONE ? '0 : cur.out.trim;
    next_verdict.length        = action == ACTION_NONE ? '0 : cur.out.length;
    next_verdict.end_of_stream = cur.out.end_of_stream || (cur_has_res && cur_res.end_of_stream);
    next_verdict.abort         = cur.out.abort;
    next_verdict.plan          = (cur_has_res && action == ACTION_STORE) ? cur_res.plan : '0;
    next_verdict.gap           = action == ACTION_CUT && cut_gap;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_verdict
    assign verdict_load[p] = fire && port_packet && cur.out.req.port == 1'(unsigned'(p));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        verdict_valid[p] <= 1'b0;
      end else if (verdict_load[p]) begin
        verdict_valid[p] <= 1'b1;
      end else if (verdict_ready[p]) begin
        verdict_valid[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (verdict_load[p]) begin
        verdict[p] <= next_verdict;
      end
    end
  end

  // cut-through notice to the direction's lane, numbered per lane for the drain start rule
  logic notice;
  assign notice = fire && packet && action == ACTION_CUT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_valid <= '0;
      lane_notices <= '0;
    end else begin
      notice_valid <= '0;
      if (notice) begin
        notice_valid[cur.out.lane] <= 1'b1;
        lane_notices[cur.out.lane] <= lane_notices[cur.out.lane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      notice_flow_id <= record.fields.flow_id;
      notice_dir <= cur.out.dir;
      notice_ctx_valid <= (record_dir ? cur.out.record.fields.dir1.ctx_valid :
          cur.out.record.fields.dir0.ctx_valid) && ((record_dir ?
          cur.out.record.fields.dir1.ctx_replay : cur.out.record.fields.dir0.ctx_replay) ==
          replay_mode);
      notice_end_of_stream <= next_verdict.end_of_stream;
      notice_abort <= cur.out.abort;
    end
  end

  // a drain created by a cut fill learns the fill's notice number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_count_valid <= 1'b0;
    end else begin
      seg_count_valid <= fire && cur_has_res && cur_res.count_needed;
    end
  end

  always_ff @(posedge clk) begin
    seg_count_seg_ptr   <= cur_res.seg_ptr;
    seg_count_cut_count <= lane_notices[cur.out.lane] + 32'(notice);
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] chain_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(NODE_PTR_W),
      .DEPTH(4)
  ) u_chain (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && need_chain),
      .in_ready (chain_fifo_ready),
      .in_data  (cur.out.req.ctl.detail[NODE_PTR_W-1:0]),
      .out_valid(chain_valid),
      .out_ready(chain_ready),
      .out_data (chain_leaf),
      .count    (chain_count)
  );

  // deleted handles come back with the next generation, from here or after the flow's arrays
  logic     free_push;
  flow_id_t free_push_id;

  assign free_push = (fire && need_free) || (seg_handle_valid && free_fifo_ready);
  assign free_push_id = (fire && need_free) ? next_flow_id : seg_handle_id;
  assign seg_handle_ready = free_fifo_ready && !(fire && need_free);

  cro_fifo #(
      .WIDTH(HANDLE_PTR_W),
      .DEPTH(4)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_fifo_ready),
      .in_data  (free_push_id),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_id),
      .count    (free_count_fifo)
  );

  // handles empty, raised once until a handle comes back
  assign raise_event = no_handle ? packet && !handles_out :
      cur.out.event_valid || (cur_has_res && cur_res.event_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handles_out <= 1'b0;
    end else if (free_push) begin
      handles_out <= 1'b0;
    end else if (fire && no_handle && packet) begin
      handles_out <= 1'b1;
    end
  end

  // events and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid    <= 1'b0;
      count_created  <= 1'b0;
      count_deleted  <= 1'b0;
      count_reason   <= '0;
      age_flush_done <= 1'b0;
    end else begin
      age_flush_done <= fire && cur.out.req.source == SOURCE_AGE_FLUSH;
      event_valid <= fire && raise_event;
      count_created <= fire && packet && record.fields.valid &&
          (cur.lookup == LOOKUP_CREATED || cur.out.recreate);
      count_deleted <= fire && cur.out.delete_flow;
      count_reason <= '0;
      if (fire && packet) begin
        count_reason[5'(reason)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      event_data <= (cur.out.event_valid || !cur_has_res) ? cur.out.event_data : cur_res.event_data;
      if (no_handle) begin
        event_data.kind <= EVENT_HANDLES_EMPTY;
      end
      if (new_id && cur.out.event_data.kind != EVENT_TABLE_FULL) begin
        event_data.flow_id <= new_flow_id;
      end
      // a pressure flush reports the blocks that cro_seg found in the direction
      if (cur_has_res && cur.out.seg_op == SEG_FLUSH && cur.out.event_valid) begin
        event_data.detail <= cur_res.event_data.detail;
      end

      // an event cro_seg raises for a packet names the packet, not the bytes kept after trim
      if (packet && cur_has_res && cur_res.event_valid) begin
        event_data.seq    <= cur.out.event_data.seq;
        event_data.detail <= cur.out.event_data.detail;
      end

      // an event of a packet without a flow names neither flow nor direction
      if (!record.fields.valid) begin
        event_data.flow_id <= '0;
        event_data.dir     <= 1'b0;
      end
    end
  end

endmodule
