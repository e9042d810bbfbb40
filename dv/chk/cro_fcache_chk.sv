module cro_fcache_chk
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lookup_ready,
    input logic                         replay_valid,
    input logic                         replay_ready,
    input pipe_req_t                    replay_req,
    input logic                         miss_valid,
    input logic                         miss_ready,
    input logic      [      MISS_W-1:0] miss_entry,
    input logic                         stash_wb_valid,
    input logic                         stash_wb_ready,
    input logic      [     STASH_W-1:0] stash_wb_slot,
    input logic                         tcpst_in_valid,
    input tcpst_in_t                    tcpst_in_data,
    input logic                         d_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checks read the kind, replay bit and set of the operation
    input op_t                          d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         d_hit,
    input logic                         a_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                          a_op,
    input logic                         c_valid,
    input op_t                          c_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         install_valid,
    input logic      [      MISS_W-1:0] install_index,
    input logic      [MISS_ENTRIES-1:0] need_install,
    input logic                         t_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                          t_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         t_victim_found,
    input way_t                         t_victim,
    input way_mask_t                    tag_valid,
    input way_mask_t                    tag_pin,
    input logic                         launch_line,
    input way_mask_t                    busy,
    input logic                         pin_add,
    input logic      [        PINS-1:0] pin_used,
    input logic                         alloc,
    input logic                         join_valid,
    input logic                         wb_hit,
    input logic      [        MISS_W:0] entries_free
);

  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // no port is open in reset
  a_lookup_ready_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |-> !lookup_ready);
  a_tcpst_quiet_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |=> !tcpst_in_valid);

  // handshakes hold until taken
  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_req
  ));
  a_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      miss_valid && !miss_ready |=> miss_valid && $stable(
      miss_entry
  ));
  a_stash_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      stash_wb_valid && !stash_wb_ready |=> stash_wb_valid && $stable(
      stash_wb_slot
  ));

  // a found record is live, because cro_tcpst deletes it again otherwise
  a_found_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcpst_in_valid && tcpst_in_data.lookup == LOOKUP_FOUND |-> tcpst_in_data.record.fields.valid);

  // a replay with a record finds its line
  a_replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_op.kind == OP_LOOKUP && d_op.replay && launch_line |-> d_hit);

  // a pinned line is never replaced or evicted, and a line in use never leaves
  a_pinned_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_op.kind inside {OP_INSTALL, OP_DROP} && t_victim_found && tag_valid[t_victim]
      |-> !tag_pin[t_victim]);
  // a pin is never added to a full list, because the list is the only record of a pin
  a_pin_room :
  assert property (@(posedge clk) disable iff (!rst_n) pin_add |-> !(&pin_used));
  a_busy_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_op.kind inside {OP_INSTALL, OP_DROP} && t_victim_found && tag_valid[t_victim]
      |-> !busy[t_victim]);

  // record cache
  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_op.kind == OP_LOOKUP && !d_op.replay && d_hit);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) alloc);
  c_miss_merged :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid);
  c_miss_in_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && wb_hit);
  c_miss_entries_busy :
  cover property (@(posedge clk) disable iff (!rst_n) entries_free == '0);

  // Operations from admission to the decision stage name different sets, because each reads the
  // line state that the one before it writes back.
  a_one_op_per_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(a_valid && t_valid && a_op.set == t_op.set) &&
      !(a_valid && c_valid && a_op.set == c_op.set) &&
      !(a_valid && d_valid && a_op.set == d_op.set) &&
      !(t_valid && c_valid && t_op.set == c_op.set) &&
      !(t_valid && d_valid && t_op.set == d_op.set) &&
      !(c_valid && d_valid && c_op.set == d_op.set));

  // the install offered from registers still needs its install
  a_install_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> need_install[install_index]);

endmodule

bind cro_fcache cro_fcache_chk u_cro_fcache_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lookup_ready  (lookup.ready),
    .tcpst_in_data (tcpst_in_data),
    .replay_valid  (lookup.replay_valid),
    .replay_ready  (lookup.replay_ready),
    .replay_req    (lookup.replay_req),
    .miss_valid    (table_port.miss_valid),
    .miss_ready    (table_port.miss_ready),
    .miss_entry    (table_port.miss_entry),
    .stash_wb_valid(table_port.stash_wb_valid),
    .stash_wb_ready(table_port.stash_wb_ready),
    .stash_wb_slot (table_port.stash_wb_slot),
    .tcpst_in_valid(tcpst_in_valid),
    .d_valid       (d_valid),
    .d_op          (d_op),
    .d_hit         (d_hit),
    .a_valid       (a_valid),
    .a_op          (a_op),
    .c_valid       (c_valid),
    .c_op          (c_op),
    .install_valid (install_valid),
    .install_index (install_index),
    .need_install  (u_miss.need_install),
    .t_valid       (t_valid),
    .t_op          (t_op),
    .t_victim_found(t_victim_found),
    .t_victim      (t_victim),
    .tag_valid     (tag_valid),
    .tag_pin       (u_tags.pin),
    .launch_line   (launch_line),
    .busy          (busy),
    .pin_add       (pin_add),
    .pin_used      (u_pins.used),
    .alloc         (alloc),
    .join_valid    (join_valid),
    .wb_hit        (wb_hit),
    .entries_free  (entries_free)
);
