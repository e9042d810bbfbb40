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
    input  logic                            seg_res_valid,
    // only the segment array and the in-order point go into the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_res_t                        seg_res,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic         [     REASONS-1:0] count_reason
);

  typedef struct packed {
    tcpst_out_t out;
    lookup_e    lookup;
    logic       fresh;
    logic [1:0] way;
  } item_t;

  localparam int ITEM_W = $bits(item_t);

  typedef enum logic [1:0] {
    SEG_IDLE,
    SEG_WAIT,
    SEG_DONE
  } seg_state_e;

  lookup_e                          side_lookup     [TCPST_LATENCY];
  logic         [              1:0] side_way        [TCPST_LATENCY];
  logic         [TCPST_LATENCY-1:0] side_fresh;
  logic         [      SPACE_W-1:0] occupancy;
  logic                             head_valid;
  item_t                            head;
  item_t                            push_item;
  logic                             pop;

  seg_state_e                       seg_state;
  seg_ptr_t                         seg_ptr;
  logic                             seg_valid;
  seq_t                             seg_next_seq;
  logic                             packet;
  logic                             port_packet;
  logic                             holds_line;
  logic                             need_seg;
  logic                             need_alloc;
  logic                             need_free;
  logic                             no_handle;
  logic                             handles_out;
  logic                             raise_event;
  logic                             reuse;
  logic                             ready_verdict;
  logic                             ready_free;
  logic                             pre;
  logic                             fire;
  logic                             record_dir;
  flow_id_t                         new_flow_id;
  flow_record_t                     record;
  dir_state_t                       dir_state;
  action_e                          action;
  reason_e                          reason;
  logic         [        PORTS-1:0] verdict_hold;
  logic         [        PORTS-1:0] verdict_load;
  verdict_t                         next_verdict;
  logic                             free_fifo_ready;
  flow_id_t                         old_flow_id;
  flow_id_t                         next_flow_id;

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

  // results wait here; the cache sends nothing the queue could not take
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                queue_in_ready;
  logic [$clog2(DISPATCH_DEPTH+1)-1:0] queue_count;
  logic [                         2:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tcpst_out_valid),
      .in_ready (queue_in_ready),
      .in_data  (push_item),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + SPACE_W'(tcpst_in_valid) - SPACE_W'(pop);
    end
  end

  assign space = SPACE_W'(unsigned'(DISPATCH_DEPTH)) - occupancy;

  // what the head needs
  assign packet = is_port(head.out.req.source) || head.out.req.source == SOURCE_FRAG;
  assign port_packet = is_port(head.out.req.source);
  assign holds_line = head.lookup == LOOKUP_FOUND || head.lookup == LOOKUP_CREATED;
  assign need_seg = !(head.out.seg_op inside {SEG_NONE, SEG_DATA});
  // a fresh refusal was made for want of a handle
  assign no_handle = head.fresh && head.lookup == LOOKUP_REFUSED;

  // a recreated flow takes the next generation of its own handle when the stack is empty
  assign reuse = head.out.recreate && !alloc_valid && alloc_empty;
  assign need_alloc = (head.out.recreate || (head.fresh && holds_line)) && !reuse;
  assign need_free = head.out.delete_flow && !reuse;
  assign record_dir = head.out.dir;
  assign old_flow_id = head.out.record.fields.flow_id;
  assign next_flow_id = '{gen: old_flow_id.gen + gen_t'(1'b1), handle: old_flow_id.handle};
  assign new_flow_id = reuse ? next_flow_id : flow_id_t'(alloc_id);

  // no segment store yet: payload that must be stored is refused
  always_comb begin
    action = head.out.action;
    reason = head.out.reason;
    if (head.out.action == ACTION_STORE) begin
      action = ACTION_NONE;
      if (reason == REASON_NONE) begin
        if ((head.out.pkt_class inside {CLASS_IN_ORDER, CLASS_PARTLY_OLD}) &&
            head.out.req.desc.port != head.out.lane) begin
          reason = REASON_OTHER_LANE;
        end else begin
          reason = REASON_NO_BUFFER;
        end
      end
    end
  end

  always_comb begin
    record    = head.out.record;
    dir_state = record_dir ? record.fields.dir1 : record.fields.dir0;
    if (seg_state == SEG_DONE && head.out.seg_op != SEG_DELETE) begin
      dir_state.seg_ptr   = seg_ptr;
      dir_state.seg_valid = seg_valid;
      dir_state.next_seq  = seg_next_seq;
    end
    if (need_alloc || reuse) begin
      record.fields.flow_id = new_flow_id;
    end

    // the lane saves a context or replay bytes for every direction that carried payload
    if (holds_line && record.fields.valid &&
        (head.out.action == ACTION_CUT || head.out.action == ACTION_STORE)) begin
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
  assign ready_verdict = !port_packet || !verdict_hold[head.out.req.port];
  assign ready_free = !need_free || free_fifo_ready;
  assign pre = head_valid && (!need_seg || seg_state == SEG_DONE) && (!need_alloc || alloc_valid);
  assign fire = pre && ready_verdict && ready_free && release_ready;
  assign pop = fire;

  assign release_valid = fire;
  assign release_key = head.out.req.key;
  assign alloc_take = fire && need_alloc;
  assign fresh_done = fire && head.fresh && holds_line;

  // segment store operation, one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_state <= SEG_IDLE;
    end else begin
      case (seg_state)
        SEG_IDLE: begin
          if (head_valid && need_seg && seg_op_ready) begin
            seg_state <= SEG_WAIT;
          end
        end
        SEG_WAIT: begin
          if (seg_res_valid) begin
            seg_state <= SEG_DONE;
          end
        end
        SEG_DONE: begin
          if (fire) begin
            seg_state <= SEG_IDLE;
          end
        end
        default: seg_state <= SEG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seg_state == SEG_WAIT && seg_res_valid) begin
      seg_ptr      <= seg_res.seg_ptr;
      seg_valid    <= seg_res.seg_valid;
      seg_next_seq <= seg_res.next_seq;
    end
  end


  assign seg_op_valid = head_valid && need_seg && seg_state == SEG_IDLE;
  always_comb begin
    seg_op = '0;
    seg_op.op = head.out.seg_op;
    seg_op.flow_id = old_flow_id;
    seg_op.dir = record_dir;
    seg_op.port = head.out.req.port;
    seg_op.slot = head.out.req.slot;
    seg_op.lane = head.out.lane;
    seg_op.seg_ptr   = record_dir ? head.out.record.fields.dir1.seg_ptr :
                                    head.out.record.fields.dir0.seg_ptr;
    seg_op.seg_valid = record_dir ? head.out.record.fields.dir1.seg_valid :
                                    head.out.record.fields.dir0.seg_valid;
    seg_op.next_seq  = record_dir ? head.out.record.fields.dir1.next_seq :
                                    head.out.record.fields.dir0.next_seq;
    seg_op.seq = head.out.seq;
    seg_op.length = head.out.length;
    seg_op.fin = head.out.req.desc.flags.fin;
    seg_op.policy = head.out.req.desc.policy;
    seg_op.detail = head.out.req.ctl.detail;
  end

  // write-back of the line
  assign wb_valid  = fire && holds_line;
  assign wb_set    = head.out.req.set;
  assign wb_way    = head.way;
  assign wb_record = record;
  assign wb_delete = head.out.delete_flow && !head.out.recreate;
  assign wb_key    = head.out.req.key;

  // verdicts
  always_comb begin
    next_verdict               = '0;
    next_verdict.slot          = head.out.req.slot;
    next_verdict.flow_valid    = record.fields.valid;
    next_verdict.flow_id       = record.fields.valid ? record.fields.flow_id : '0;
    next_verdict.dir           = record.fields.valid && head.out.dir;
    next_verdict.reason        = reason;
    next_verdict.action        = action;
    next_verdict.lane          = head.out.lane;
    next_verdict.offset        = head.out.offset;
    next_verdict.trim          = action == ACTION_NONE ? '0 : head.out.trim;
    next_verdict.length        = action == ACTION_NONE ? '0 : head.out.length;
    next_verdict.end_of_stream = head.out.end_of_stream;
    next_verdict.abort         = head.out.abort;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_verdict
    assign verdict_load[p] = fire && port_packet && head.out.req.port == 1'(unsigned'(p));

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

  // cut-through notice to the direction's lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_valid <= '0;
    end else begin
      notice_valid <= '0;
      if (fire && packet && action == ACTION_CUT) begin
        notice_valid[head.out.lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      notice_flow_id <= record.fields.flow_id;
      notice_dir <= head.out.dir;
      notice_ctx_valid <= (record_dir ? head.out.record.fields.dir1.ctx_valid :
          head.out.record.fields.dir0.ctx_valid) && ((record_dir ?
          head.out.record.fields.dir1.ctx_replay : head.out.record.fields.dir0.ctx_replay) ==
          replay_mode);
      notice_end_of_stream <= head.out.end_of_stream;
      notice_abort <= head.out.abort;
    end
  end

  // deleted handles come back with the next generation
  cro_fifo #(
      .WIDTH(HANDLE_PTR_W),
      .DEPTH(4)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && need_free),
      .in_ready (free_fifo_ready),
      .in_data  (next_flow_id),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_id),
      .count    (free_count)
  );

  // handles empty, raised once until a handle comes back
  assign raise_event = no_handle ? packet && !handles_out : head.out.event_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handles_out <= 1'b0;
    end else if (fire && need_free) begin
      handles_out <= 1'b0;
    end else if (fire && no_handle && packet) begin
      handles_out <= 1'b1;
    end
  end

  // events and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid   <= 1'b0;
      count_created <= 1'b0;
      count_deleted <= 1'b0;
      count_reason  <= '0;
    end else begin
      event_valid <= fire && raise_event;
      count_created <= fire && packet && record.fields.valid &&
          (head.lookup == LOOKUP_CREATED || head.out.recreate);
      count_deleted <= fire && head.out.delete_flow;
      count_reason <= '0;
      if (fire && packet) begin
        count_reason[5'(reason)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      event_data <= head.out.event_data;
      if (no_handle) begin
        event_data.kind <= EVENT_HANDLES_EMPTY;
      end
      if ((need_alloc || reuse) && head.out.event_data.kind != EVENT_TABLE_FULL) begin
        event_data.flow_id <= new_flow_id;
      end

      // an event of a packet without a flow names neither flow nor direction
      if (!record.fields.valid) begin
        event_data.flow_id <= '0;
        event_data.dir     <= 1'b0;
      end
    end
  end

endmodule
