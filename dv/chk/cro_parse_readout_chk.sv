module cro_parse_readout_chk (
    input logic clk,
    input logic rst_n,
    input logic bypass_push,
    input logic bypass_in_ready,
    input logic r1_valid,
    input logic ctx_in_ready,
    input logic r3_valid,
    input logic beat_in_ready,
    input logic bypass_pop,
    input logic head_pop,
    input logic flush_pending,
    input logic beat_pop,
    input logic pt_push,
    input logic pt_in_ready,
    input logic cut_push,
    input logic cut_in_ready,
    input logic store_push,
    input logic store_in_ready,
    input logic frag_push,
    input logic frag_in_ready
);

  // internal queues never refuse
  a_bypass_room :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_push |-> bypass_in_ready);
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> ctx_in_ready);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) r3_valid |-> beat_in_ready);

  // one packet picked a cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass_pop && head_pop));

  // pushes only into buffers with room, and pass-through never runs ahead of its payload
  a_pt_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pt_push |-> pt_in_ready);
  a_cut_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cut_push |-> cut_in_ready);
  a_store_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) store_push |-> store_in_ready);
  a_frag_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) frag_push |-> frag_in_ready);
  a_pop_pushes_pt :
  assert property (@(posedge clk) disable iff (!rst_n) beat_pop == pt_push);
  a_flush_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cut_push, store_push, frag_push}));
  a_flush_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_pending && beat_pop |-> cut_push || store_push || frag_push);

endmodule

bind cro_parse_readout cro_parse_readout_chk u_cro_parse_readout_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bypass_push    (commit_valid && (commit.kind == SLOT_BYPASS || commit.kind == SLOT_FRAG)),
    .bypass_in_ready(bypass_in_ready),
    .r1_valid       (r1_valid),
    .ctx_in_ready   (ctx_in_ready),
    .r3_valid       (r3_valid),
    .beat_in_ready  (beat_in_ready),
    .bypass_pop     (bypass_pop),
    .head_pop       (head_pop),
    .flush_pending  (flush_pending),
    .beat_pop       (beat_pop),
    .pt_push        (pt_push),
    .pt_in_ready    (pt_in_ready),
    .cut_push       (cut_push),
    .cut_in_ready   (cut_in_ready),
    .store_push     (store_push),
    .store_in_ready (store_in_ready),
    .frag_push      (frag_push),
    .frag_in_ready  (frag_in_ready)
);
