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
    input logic [      1:0] ram_we,
    input logic [      1:0] ram_re,
    input logic             fill_bank,
    input logic [LANES-1:0] update_bank,
    input logic [LANES-1:0] claim_bank,
    input logic             read_valid,
    input logic             read_space,
    input logic [      1:0] write_valid,
    input logic [      1:0] write_ready,
    input logic             refs_held,
    input logic             evict_held,
    input logic             alloc_valid,
    input logic             alloc_hit,
    input logic             alloc_do,
    input logic [LANES-1:0] park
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

  // one read and one write per cycle on each data ram bank
  a_claims_in_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (claim_grant == '1) |-> (claim_bank[0] != claim_bank[1]));
  a_updates_in_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_ready == '1) |-> (update_bank[0] != update_bank[1]));
  a_fill_not_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> ram_we[fill_bank] && !(update_ready[0] && (update_bank[0] == fill_bank))
      && !(update_ready[1] && (update_bank[1] == fill_bank)));
  a_no_read_without_use :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re != '0 |-> claim_grant != '0);

  // slot reads and write-throughs are offered only with room for them
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_space);
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) (write_valid & ~write_ready) == '0);

  // an entry that a waiting notice holds is never evicted
  a_held_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(refs_held && evict_held));

  // context cache
  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_hit);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_do);
  c_miss_evicts :
  cover property (@(posedge clk) disable iff (!rst_n) evict_held);
  c_write_through :
  cover property (@(posedge clk) disable iff (!rst_n) (write_valid & write_ready) != '0);
  c_notice_parked :
  cover property (@(posedge clk) disable iff (!rst_n) park != '0);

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
    .fill_bank(fill_bank),
    .update_bank(update_bank),
    .claim_bank({claim_way[1][0], claim_way[0][0]}),
    .read_valid(read_valid),
    .read_space(read_space),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .refs_held(refs[alloc_set][alloc_way] != '0),
    .evict_held(alloc_do && tags[alloc_set][alloc_way].valid),
    .alloc_valid(alloc_valid),
    .alloc_hit(alloc_hit),
    .alloc_do(alloc_do),
    .park(park)
);
