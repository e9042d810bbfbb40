module cro_age_track_chk
  import cro_pkg::*;
#(
    parameter int ENTRIES = 16,
    parameter int INDEX_W = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush_valid,
    input logic                                  flush_ready,
    input ctl_req_t                              flush_req,
    input logic     [ENTRIES-1:0]                entry_valid,
    input flow_id_t [ENTRIES-1:0]                entry_flow,
    input logic     [ENTRIES-1:0]                entry_dir,
    input logic     [ENTRIES-1:0][BLOCK_PTR_W:0] entry_blocks,
    input logic                                  select,
    input logic     [INDEX_W-1:0]                max_index,
    input logic                                  replace,
    input logic     [INDEX_W-1:0]                target,
    input logic                                  report_keyed,
    input logic                                  pressure,
    input logic                                  flush_done,
    input logic                                  busy,
    input flow_id_t                              busy_flow,
    input logic                                  busy_dir
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // flush slot
  a_flush_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !flush_valid);
  a_flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && $past(
      flush_valid && !flush_ready && rst_n
  ) |-> flush_valid && $stable(
      flush_req
  ));
  a_flush_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> flush_req.source == SOURCE_AGE_FLUSH && flush_req.detail != '0);
  a_select_under_pressure :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> pressure && entry_valid[max_index]);

  // a selected direction leaves the table unless a new report takes its slot
  a_selected_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      select && !(replace && target == max_index) |=> !entry_valid[$past(
      max_index
  )]);
  a_replace_keyed :
  assert property (@(posedge clk) disable iff (!rst_n) replace |-> report_keyed);
  a_select_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> !select);

  // one flush on its way at a time, and its direction is not tracked meanwhile
  logic [1:0] on_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_way <= '0;
    end else begin
      on_way <= on_way + 2'(select) - 2'(flush_done && on_way != '0);
    end
  end

  a_one_on_way :
  assert property (@(posedge clk) disable iff (!rst_n) on_way <= 2'd1);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> on_way == 2'd1);

  // tracker contents: one entry per direction, each holding blocks
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_blocks_held :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[i] |-> entry_blocks[i] != '0);
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid[i] && entry_valid[j] && entry_flow[i] == entry_flow[j] &&
            entry_dir[i] == entry_dir[j]));
    end
    a_on_way_untracked :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(busy && entry_valid[i] && entry_flow[i] == busy_flow && entry_dir[i] == busy_dir));
  end

endmodule

bind cro_age_track cro_age_track_chk #(
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W)
) u_cro_age_track_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_valid (flush.valid),
    .flush_ready (flush.ready),
    .flush_req   (flush.req),
    .entry_valid (entry_valid),
    .entry_flow  (entry_flow),
    .entry_dir   (entry_dir),
    .entry_blocks(entry_blocks),
    .select      (select),
    .max_index   (max_index),
    .replace     (replace),
    .target      (target),
    .report_keyed(report.keyed),
    .pressure    (pressure),
    .flush_done  (flush_done),
    .busy        (busy),
    .busy_flow   (busy_flow),
    .busy_dir    (busy_dir)
);
