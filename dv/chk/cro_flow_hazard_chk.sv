module cro_flow_hazard_chk
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic      [HAZARD_ENTRIES-1:0] entry_valid,
    input flow_key_t                      entry_key  [HAZARD_ENTRIES],
    input logic                           in_valid,
    input logic                           in_take,
    input logic                           in_parked,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checks read the owner fields
    input req_meta_t                      in_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [HAZARD_ENTRIES-1:0] match,
    input logic                           rel_valid,
    input logic      [HAZARD_ENTRIES-1:0] rel_match,
    input logic                           out_valid,
    input logic                           out_ready,
    input pipe_req_t                      out_req,
    input logic      [          PARK_W:0] park_free,
    input logic                           replay_push,
    input logic                           more_behind
);

  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  // one entry per key
  for (genvar a = 0; a < HAZARD_ENTRIES; a++) begin : g_a
    for (genvar b = a + 1; b < HAZARD_ENTRIES; b++) begin : g_b
      a_key_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid[a] && entry_valid[b] && entry_key[a] == entry_key[b]));
    end
  end

  // a release always finds its flow, an owner always finds its entry
  a_release_found :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> $onehot(rel_match));
  a_owner_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_meta.owned |-> match[in_meta.entry]);
  a_park_once :
  assert property (@(posedge clk) disable iff (!rst_n) in_parked |-> in_take && !in_meta.owned);

  a_park_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) park_free <= (PARK_W + 1)'(PARK_SLOTS));

  // lookup handshake
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || history != 2'b11)
      out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ));
  a_out_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |=> !out_valid);

  // hazard parking
  c_parked :
  cover property (@(posedge clk) disable iff (!rst_n) in_parked);
  c_represented :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_take && in_meta.owned);
  c_park_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) park_free == '0);
  c_replay_released :
  cover property (@(posedge clk) disable iff (!rst_n) replay_push);
  c_replay_with_more_behind :
  cover property (@(posedge clk) disable iff (!rst_n) replay_push && more_behind);

endmodule

bind cro_flow_hazard cro_flow_hazard_chk u_cro_flow_hazard_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .entry_valid(entry_valid),
    .entry_key  (entry_key),
    .in_valid   (in_valid),
    .in_take    (in_take),
    .in_parked  (in_parked),
    .in_meta    (in_meta),
    .match      (match),
    .rel_valid  (rel_valid),
    .rel_match  (rel_match),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_req    (out_req),
    .park_free  (park_free),
    .replay_push(replay_push),
    .more_behind(entry[rel_index].queued && entry[rel_index].head != entry[rel_index].tail)
);
