module cro_emit_cache_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             fill_valid,
    input logic             fill_filling,
    input logic [LANES-1:0] claim_grant,
    input logic [LANES-1:0] update_valid,
    input logic [LANES-1:0] update_ready,
    input logic [LANES-1:0] update_busy,
    input logic             ram_we,
    input logic             ram_re,
    input logic             alloc_do,
    input logic             alloc_need_read,
    input logic             cmd_valid,
    input logic             cmd_space
);

  // a fill lands only on an entry waiting for it
  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_filling);

  // an update lands only on an entry pinned by its burst
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_update_pinned :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid[l] && update_ready[l] |-> update_busy[l]);
  end

  // one read and one write per cycle on the data ram
  a_one_claim_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(claim_grant));
  a_victim_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_do && alloc_need_read |-> claim_grant == '0);
  a_fill_not_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> ram_we && (update_ready == '0));
  a_no_read_without_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_re |-> (claim_grant != '0) || (alloc_do && alloc_need_read));

  // the slot queue always has room for the command in flight
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> $past(cmd_space));

endmodule

bind cro_emit_cache cro_emit_cache_chk u_cro_emit_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill_valid),
    .fill_filling(tags[fill_set][fill_way].filling),
    .claim_grant(claim_grant),
    .update_valid(update_valid),
    .update_ready(update_ready),
    .update_busy({
      tags[update_set[1]][update_way[1]].busy, tags[update_set[0]][update_way[0]].busy
    }),
    .ram_we(ram_we),
    .ram_re(ram_re),
    .alloc_do(alloc_do),
    .alloc_need_read(alloc_need_read),
    .cmd_valid(cmd_valid),
    .cmd_space(cmd_space)
);
