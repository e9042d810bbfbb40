module cro_fcache
  import cro_pkg::*;
  import cro_fcache_pkg::*;
#(
    parameter int SPACE_W = 5
) (
    input  logic                clk,
    input  logic                rst_n,
    // only the pickup bit and the table base are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  time_t               now,
           cro_lookup_if.fcache lookup,
           cro_pipe_if.fcache   pipe,
           cro_table_if.fcache  table_port,
    output logic                tcpst_in_valid,
    output tcpst_in_t           tcpst_in_data,
           cro_wb_if.fcache     writeback,
           cro_mem_rd_if.client mem_rd,
           cro_mem_wr_if.client mem_wr,
           cro_stat_if.source   stat
);

  // side band with the lookup front end
  logic                           lookup_replay;
  lookup_e                        lookup_status;
  lookup_e                        replay_status;
  logic        [CREDIT_OUT_W-1:0] lookup_credit;
  fcache_set_t                    rehome_set;
  lookup_e                        tcpst_in_lookup;
  logic        [             1:0] tcpst_in_way;
  logic                           tcpst_in_fresh;
  logic                           handle_room;
  logic        [     SPACE_W-1:0] dispatch_space;

  assign lookup_replay = pipe.lookup_replay;
  assign lookup_status = pipe.lookup_status;
  assign pipe.replay_status = replay_status;
  assign pipe.lookup_credit = lookup_credit;
  assign rehome_set = pipe.rehome_set;
  assign pipe.tcpst_lookup = tcpst_in_lookup;
  assign pipe.tcpst_way = tcpst_in_way;
  assign pipe.tcpst_fresh = tcpst_in_fresh;
  assign handle_room = pipe.handle_room;
  assign dispatch_space = pipe.dispatch_space;



  // stage registers: admitted, tag read, data read, decision, tcpst
  logic                       a_valid;
  op_t                        a_op;
  pipe_req_t                  a_req;
  logic                       t_valid;
  op_t                        t_op;
  pipe_req_t                  t_req;
  logic                       c_valid;
  op_t                        c_op;
  pipe_req_t                  c_req;
  way_mask_t                  c_read;
  home_t                      c_home            [FCACHE_WAYS];
  way_mask_t                  c_line_valid;
  way_mask_t                  c_dirty;
  logic                       t_victim_found;
  way_t                       t_victim;
  logic                       c_victim_found;
  way_t                       c_victim;
  logic                       c_miss_hit;
  logic         [ MISS_W-1:0] c_miss_index;
  miss_state_e                c_miss_state;
  logic                       d_valid;
  op_t                        d_op;
  pipe_req_t                  d_req;
  logic                       d_hit;
  way_t                       d_way;
  flow_record_t               d_record;
  home_t                      d_home;
  logic                       d_line_valid;
  logic                       d_dirty;
  logic                       d_victim_found;
  logic                       d_miss_hit;
  logic         [ MISS_W-1:0] d_miss_index;
  miss_state_e                d_miss_state;
  logic                       e_valid;

  // admission
  op_t                        op_in;
  pipe_req_t                  req_in;
  logic                       take_maint;
  logic                       take_drop;
  logic                       drop_valid;
  fcache_set_t                drop_set;
  way_t                       drop_way;
  logic                       dropping_any;
  logic                       admit;

  logic         [   PIPE_W:0] misses_in_pipe;

  // tags
  home_t                      tag_home          [FCACHE_WAYS];
  logic                       tags_ready;
  way_mask_t                  tag_valid;
  way_mask_t                  tag_dirty;
  logic                       home_write;
  way_t                       home_write_way;
  home_t                      home_write_value;
  logic                       line_update;
  logic                       line_valid_new;
  logic                       line_dirty_new;
  way_mask_t                  tag_pin;

  // data
  way_mask_t                  read_mask;
  flow_record_t               bank_record       [FCACHE_WAYS];
  logic                       pressure;
  logic                       install_write;
  way_mask_t                  key_match;
  logic                       c_hit;
  way_t                       c_hit_way;
  way_t                       c_sel_way;

  way_mask_t                  busy;

  // miss entries
  logic                       find_hit;
  logic         [ MISS_W-1:0] find_index;
  miss_state_e                find_state;
  way_mask_t                  held;
  flow_key_t                  info_key;
  fcache_set_t                info_set;
  home_t                      info_home;
  logic                       alloc;
  miss_state_e                alloc_state;
  logic                       launch_fresh;
  logic                       refusal_no_handle;
  logic                       join_valid;
  logic                       pop;
  logic                       pop_last;
  logic                       installed;
  logic                       install_failed;
  logic                       rehomed;
  queued_t                    token;
  logic                       fill_read;
  logic         [ MISS_W-1:0] fill_read_index;
  flow_record_t               fill_read_record;
  logic                       install_valid;
  logic         [ MISS_W-1:0] install_index;
  logic         [   MISS_W:0] entries_free;
  logic         [QUEUE_W+1:0] slots_free;
  logic         [QUEUE_W+1:0] credit_raw;

  // write-back buffer
  logic                       wb_hit;
  logic         [   WB_W-1:0] wb_index;
  flow_record_t               wb_record;
  logic                       wb_push;
  flow_key_t                  wb_push_key;
  home_t                      wb_push_home;
  flow_record_t               wb_push_record;
  logic                       wb_drop;
  logic         [     WB_W:0] wb_free;
  logic                       wb_left;
  logic         [   WB_W-1:0] wb_left_index;
  logic                       wb_hold;
  logic                       wb_offering;
  logic                       wb_deleting;
  logic                       deletion_pending;

  // pins
  logic                       pin_add;
  logic                       pin_on_line;

  // decision outputs
  logic                       launch;
  flow_record_t               launch_record;
  lookup_e                    launch_status;
  logic                       launch_line;
  logic                       divert;


  // admission: rehome, then install, then lookups
  cro_fcache_admit #(
      .SPACE_W(SPACE_W)
  ) u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (tags_ready),
      .pressure      (pressure),
      .wb_free       (wb_free),
      .wb_offering   (wb_offering),
      .dispatch_space(dispatch_space),
      .a_valid       (a_valid),
      .a_op          (a_op),
      .t_valid       (t_valid),
      .t_op          (t_op),
      .c_valid       (c_valid),
      .c_op          (c_op),
      .d_valid       (d_valid),
      .d_op          (d_op),
      .e_valid       (e_valid),
      .rehome_valid  (table_port.rehome_valid),
      .rehome_ready  (table_port.rehome_ready),
      .rehome_key    (table_port.rehome_key),
      .rehome_from   (table_port.rehome_from),
      .rehome_to     (table_port.rehome_to),
      .rehome_set    (rehome_set),
      .install_valid (install_valid),
      .install_index (install_index),
      .info_key      (info_key),
      .info_set      (info_set),
      .info_home     (info_home),
      .take_maint    (take_maint),
      .drop_valid    (drop_valid),
      .drop_set      (drop_set),
      .drop_way      (drop_way),
      .dropping_any  (dropping_any),
      .take_drop     (take_drop),
      .lookup_valid  (lookup.valid),
      .lookup_req    (lookup.req),
      .lookup_replay (lookup_replay),
      .lookup_status (lookup_status),
      .take_lookup   (lookup.ready),
      .admit         (admit),
      .op_in         (op_in),
      .req_in        (req_in),
      .misses_in_pipe(misses_in_pipe)
  );

  // The admitted operation is registered before the tag read, because the read address drives
  // every macro of the tag arrays.
  // While a write queue is long, the operation at A waits there and reads the tags again, so the
  // data RAMs stop being read one cycle after the queue grew, as they would without stage A.
  logic a_hold;

  assign a_hold = a_valid && pressure;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      t_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      a_valid <= admit || a_hold;
      t_valid <= a_valid && !pressure;
      c_valid <= t_valid;
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!a_hold) begin
      a_op  <= op_in;
      a_req <= req_in;
    end
    t_op  <= a_op;
    t_req <= a_req;
  end

  // tag stage
  cro_fcache_tags u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (tags_ready),
      .read        (a_valid),
      .read_set    (a_op.set),
      .home        (tag_home),
      .valid       (tag_valid),
      .dirty       (tag_dirty),
      .pick_valid  (t_valid),
      .pick_op     (t_op),
      .busy        (busy),
      .held        (held),
      .read_mask   (read_mask),
      .victim_found(t_victim_found),
      .victim      (t_victim),
      .installed   (installed),
      .home_write  (home_write),
      .write_set   (d_op.set),
      .write_way   (home_write_way),
      .write_home  (home_write_value),
      .line_update (line_update),
      .line_valid  (line_valid_new),
      .line_dirty  (line_dirty_new),
      .line_used   (launch && launch_line),
      .pin         (tag_pin)
  );

  // lines in use by a request in flight, written back in launch order
  cro_fcache_inflight u_inflight (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (launch && launch_line),
      .push_set       (d_op.set),
      .push_way       (d_way),
      .pop            (writeback.valid),
      .pop_set        (writeback.set),
      .pop_way        (writeback.way),
      .pop_delete     (writeback.delete_flow),
      .busy_set       (t_op.set),
      .busy           (busy),
      .drop_valid     (drop_valid),
      .drop_set       (drop_set),
      .drop_way       (drop_way),
      .drop_taken     (take_drop),
      .dropping_any   (dropping_any),
      .drop_end       (t_valid && t_op.kind == OP_DROP),
      .drop_end_way   (t_op.way),
      .drop_end_pinned(tag_pin[t_op.way] && tag_valid[t_op.way]),
      .unpin          (table_port.unpin_valid)
  );

  always_ff @(posedge clk) begin
    c_op           <= t_op;
    c_req          <= t_req;
    c_read         <= read_mask;
    c_line_valid   <= tag_valid;
    c_dirty        <= tag_dirty;
    c_miss_hit     <= find_hit;
    c_miss_index   <= find_index;
    c_miss_state   <= find_state;
    c_victim_found <= t_victim_found;
    c_victim       <= t_victim;
    for (int w = 0; w < FCACHE_WAYS; w++) begin
      c_home[w] <= tag_home[w];
    end
  end

  cro_fcache_data u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .read          (read_mask),
      .read_set      (t_op.set),
      .record        (bank_record),
      .write_a       (writeback.valid),
      .write_a_set   (writeback.set),
      .write_a_way   (writeback.way),
      .write_a_record(writeback.record),
      .write_b       (install_write),
      .write_b_set   (d_op.set),
      .write_b_way   (home_write_way),
      .write_b_record(fill_read_record),
      .pressure      (pressure)
  );

  // data stage: the key decides, the tags only pick what to read
  always_comb begin
    key_match = '0;
    c_hit     = 1'b0;
    c_hit_way = '0;
    for (int w = FCACHE_WAYS - 1; w >= 0; w--) begin
      key_match[w] = c_read[w] && bank_record[w].fields.key == c_op.key;
      if (key_match[w]) begin
        c_hit     = 1'b1;
        c_hit_way = way_t'(unsigned'(w));
      end
    end
    c_sel_way = (c_op.kind == OP_INSTALL || c_op.kind == OP_DROP) ? c_victim : c_hit_way;
  end

  assign fill_read = c_valid && (c_op.kind == OP_INSTALL || (c_op.kind == OP_REHOME && c_miss_hit));
  assign fill_read_index = (c_op.kind == OP_INSTALL) ? c_op.entry : c_miss_index;

  always_ff @(posedge clk) begin
    d_op           <= c_op;
    d_victim_found <= c_victim_found;
    d_req          <= c_req;
    d_hit          <= c_hit;
    d_way          <= c_sel_way;
    d_record       <= bank_record[c_sel_way];
    d_home         <= c_home[c_sel_way];
    d_line_valid   <= c_line_valid[c_sel_way];
    d_dirty        <= c_dirty[c_sel_way];
    d_miss_hit     <= c_miss_hit;
    d_miss_index   <= c_miss_index;
    d_miss_state   <= c_miss_state;
  end

  // decision stage

  always_comb begin
    token = '0;
    token.source = d_req.source;
    token.port = d_req.port;
    token.slot = d_req.slot;
    token.create =
        may_create(d_req.source, d_req.desc.flags.syn, d_req.desc.flags.ack, cfg.midstream_pickup);
    token.ctl = d_req.ctl;
  end

  cro_fcache_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid            (d_valid),
      .op               (d_op),
      .create           (token.create),
      .handle_room      (handle_room),
      .hit              (d_hit),
      .way              (d_way),
      .record           (d_record),
      .home             (d_home),
      .line_valid       (d_line_valid),
      .dirty            (d_dirty),
      .victim_found     (d_victim_found),
      .miss_hit         (d_miss_hit),
      .miss_state       (d_miss_state),
      .refusal_no_handle(refusal_no_handle),
      .wb_hit           (wb_hit),
      .wb_index         (wb_index),
      .wb_record        (wb_record),
      .wb_left          (wb_left),
      .wb_left_index    (wb_left_index),
      .fill_record      (fill_read_record),
      .launch           (launch),
      .launch_record    (launch_record),
      .launch_status    (launch_status),
      .launch_line      (launch_line),
      .launch_fresh     (launch_fresh),
      .divert           (divert),
      .alloc            (alloc),
      .alloc_state      (alloc_state),
      .join_valid       (join_valid),
      .pop              (pop),
      .pop_last         (pop_last),
      .installed        (installed),
      .install_failed   (install_failed),
      .install_write    (install_write),
      .rehomed          (rehomed),
      .wb_push          (wb_push),
      .wb_push_key      (wb_push_key),
      .wb_push_home     (wb_push_home),
      .wb_push_record   (wb_push_record),
      .wb_drop          (wb_drop),
      .home_write       (home_write),
      .home_write_way   (home_write_way),
      .home_write_value (home_write_value),
      .line_update      (line_update),
      .line_valid_new   (line_valid_new),
      .line_dirty_new   (line_dirty_new),
      .ack_valid        (table_port.rehome_ack_valid),
      .ack_cached       (table_port.rehome_ack_cached),
      .ack_record       (table_port.rehome_ack_record),
      .pin_add          (pin_add),
      .pin_on_line      (pin_on_line),
      .stat_inc         (stat.inc)
  );

  // tcpst and divert registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid             <= 1'b0;
      lookup.divert_valid <= 1'b0;
    end else begin
      e_valid             <= launch;
      lookup.divert_valid <= divert;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      tcpst_in_data.req    <= d_req;
      tcpst_in_data.record <= launch_record;
      tcpst_in_data.lookup <= launch_status;
      tcpst_in_data.now    <= now;
      tcpst_in_way         <= d_way;
      tcpst_in_fresh       <= launch_fresh;
    end
    lookup.divert_key <= d_op.key;
  end

  assign tcpst_in_valid  = e_valid;
  assign tcpst_in_lookup = tcpst_in_data.lookup;

  // miss entries
  cro_fcache_miss u_miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .find_key         (t_op.key),
      .find_hit         (find_hit),
      .find_index       (find_index),
      .find_state       (find_state),
      .held_set         (t_op.set),
      .held             (held),
      .info_index       (install_index),
      .info_key         (info_key),
      .info_set         (info_set),
      .info_home        (info_home),
      .alloc            (alloc),
      .alloc_state      (alloc_state),
      .alloc_key        (d_op.key),
      .alloc_bucket1    (d_op.bucket1),
      .alloc_bucket2    (d_op.bucket2),
      .alloc_set        (d_op.set),
      .alloc_wait       (wb_index),
      .join_valid       (join_valid),
      .join_index       (d_miss_index),
      .token            (token),
      .pop              (pop),
      .pop_index        (d_miss_index),
      .pop_last         (pop_last),
      .installed        (installed),
      .install_failed   (install_failed),
      .install_index    (d_op.entry),
      .install_way      (d_way),
      .rehomed          (rehomed),
      .rehome_index     (d_miss_index),
      .rehome_home      (d_op.home_to),
      .fill_valid       (table_port.fill_valid),
      .fill_entry       (table_port.fill_entry),
      .fill_status      (table_port.fill_status),
      .fill_record      (table_port.fill_record),
      .fill_home        (table_port.fill_home),
      .fill_read        (fill_read),
      .fill_read_index  (fill_read_index),
      .fill_read_record (fill_read_record),
      .refusal_index    (d_miss_index),
      .refusal_no_handle(refusal_no_handle),
      .wb_left          (wb_left),
      .wb_left_index    (wb_left_index),
      .miss_hold        (deletion_pending),
      .miss_valid       (table_port.miss_valid),
      .miss_ready       (table_port.miss_ready),
      .miss_entry       (table_port.miss_entry),
      .miss_key         (table_port.miss_key),
      .miss_bucket1     (table_port.miss_bucket1),
      .miss_bucket2     (table_port.miss_bucket2),
      .miss_create      (table_port.miss_may_create),
      .install_valid    (install_valid),
      .install_index_out(install_index),
      .install_taken    (take_maint),
      .replay_valid     (lookup.replay_valid),
      .replay_ready     (lookup.replay_ready),
      .replay_req       (lookup.replay_req),
      .replay_status    (replay_status),
      .entries_free     (entries_free),
      .slots_free       (slots_free)
  );

  // credit left for requests not yet at the decision stage
  assign credit_raw = ((QUEUE_W + 2)'(entries_free) < slots_free) ?
      (QUEUE_W + 2)'(entries_free) : slots_free;
  assign lookup_credit = (credit_raw > (QUEUE_W + 2)'(misses_in_pipe)) ?
      CREDIT_OUT_W'(credit_raw - (QUEUE_W + 2)'(misses_in_pipe)) : '0;

  // write-back buffer, searched at the decision stage
  assign wb_hold = (a_valid && a_op.kind == OP_REHOME) || (t_valid && t_op.kind == OP_REHOME) ||
      (c_valid && c_op.kind == OP_REHOME) || (d_valid && d_op.kind == OP_REHOME);

  cro_fcache_wb u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .base           (cfg.base_flow_table),
      .find_key       (d_op.key),
      .find_hit       (wb_hit),
      .find_index     (wb_index),
      .find_record    (wb_record),
      .push           (wb_push),
      .push_key       (wb_push_key),
      .push_home      (wb_push_home),
      .push_record    (wb_push_record),
      .drop           (wb_drop),
      .drop_index     (wb_index),
      .free_count     (wb_free),
      .hold           (wb_hold),
      .mem_wr         (mem_wr),
      .stash_wb_valid (table_port.stash_wb_valid),
      .stash_wb_ready (table_port.stash_wb_ready),
      .stash_wb_slot  (table_port.stash_wb_slot),
      .stash_wb_record(table_port.stash_wb_record),
      .offering       (wb_offering),
      .left           (wb_left),
      .left_index     (wb_left_index),
      .deleting       (wb_deleting)
  );

  // A new miss is not offered from a deletion's write-back until its invalid record has left the
  // write-back buffer, so that the engine reads the freed way or stash slot as free. The flag is
  // registered to keep it off the miss search. It is set by the write-back itself, so the hold
  // starts in the cycle after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deletion_pending <= 1'b0;
    end else begin
      deletion_pending <= (writeback.valid && writeback.delete_flow) || dropping_any ||
          (a_valid && a_op.kind == OP_DROP) || (t_valid && t_op.kind == OP_DROP) ||
          (c_valid && c_op.kind == OP_DROP) || (d_valid && d_op.kind == OP_DROP) || wb_deleting;
    end
  end

  // pinned lines and filled entries
  cro_fcache_pins u_pins (
      .clk          (clk),
      .rst_n        (rst_n),
      .add          (pin_add),
      .add_key      (d_op.key),
      .add_on_line  (pin_on_line),
      .add_set      (d_op.set),
      .add_way      (d_way),
      .add_entry    (d_miss_index),
      .installed    (installed),
      .install_entry(d_op.entry),
      .install_set  (d_op.set),
      .install_way  (d_way),
      .unpin        (table_port.unpin_valid),
      .unpin_key    (table_port.unpin_key),
      .query_set    (t_op.set),
      .query_pin    (tag_pin)
  );

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the line is found by its set and way, and writes ask for no completion
  logic unused;
  assign unused = (^writeback.key) ^ mem_wr.rsp_valid ^ (^mem_wr.rsp_tag) ^
      mem_rd.req_ready ^ mem_rd.rsp_valid ^ (^mem_rd.rsp_data) ^ (^mem_rd.rsp_tag) ^
      mem_rd.rsp_last;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // the engine writes created records through itself
  assign table_port.claim_release_valid = 1'b0;
  assign table_port.claim_release_bucket = '0;

  assign mem_rd.req_valid = 1'b0;
  assign mem_rd.req_addr = '0;
  assign mem_rd.req_beats = '0;
  assign mem_rd.req_tag = '0;

  for (genvar i = 0; i < 2; i++) begin : g_stat
    assign stat.amount[i] = 16'd1;
  end

endmodule
