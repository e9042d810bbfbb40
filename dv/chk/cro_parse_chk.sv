module cro_parse_chk
  import cro_pkg::*;
  import cro_parse_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rx_valid,
    input logic                       rx_ready,
    input data_t                      rx_data,
    input keep_t                      rx_keep,
    input logic                       rx_last,
    input logic                       pt_valid,
    input logic                       pt_ready,
    input data_t                      pt_data,
    input keep_t                      pt_keep,
    input logic                       pt_last,
    input pt_user_t                   pt_user,
    input logic                       desc_valid,
    input logic                       desc_ready,
    input desc_t                      desc_data,
    input logic                       reread_valid,
    input logic                       reread_ready,
    input slot_t                      reread_slot,
    input logic                       reread_rsp_valid,
    input logic                       frag_valid,
    input logic                       frag_ready,
    input desc_t                      frag_data,
    input logic                       frag_reread_ready,
    input logic                       verdict_valid,
    input logic                       verdict_ready,
    input verdict_t                   verdict,
    input logic                       cut_valid,
    input logic                       cut_ready,
    input data_t                      cut_data,
    input keep_t                      cut_keep,
    input logic                       cut_last,
    input pay_meta_t                  cut_meta,
    input logic                       store_valid,
    input logic                       store_ready,
    input data_t                      store_data,
    input keep_t                      store_keep,
    input logic                       store_last,
    input pay_meta_t                  store_meta,
    input logic                       event_valid,
    input logic       [PORT_SLOT_W:0] slot_head,
    input logic       [PORT_SLOT_W:0] slot_tail,
    input logic                       reserve_valid,
    input port_slot_t                 reserve_slot,
    input logic                       commit_valid,
    input slot_kind_e                 commit_kind,
    input slot_t                      commit_slot,
    input logic                       done_valid,
    input port_slot_t                 done_slot
);

  // nothing accepted in reset, and nothing offered once a reset edge has passed
  // two sampled edges are required because the first sample can precede any clock edge
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_ready && !verdict_ready && !reread_ready);
  a_valid_after_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |=> !pt_valid && !desc_valid && !frag_valid
      && !cut_valid && !store_valid && !reread_rsp_valid && !event_valid);

  // axi4-stream stability, outputs
  a_pt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_valid && !pt_ready |=> pt_valid && $stable(
      {pt_data, pt_keep, pt_last, pt_user}
  ));
  a_cut_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_valid && !cut_ready |=> cut_valid && $stable(
      {cut_data, cut_keep, cut_last, cut_meta}
  ));
  a_store_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid && !store_ready |=> store_valid
      && $stable(
      {store_data, store_keep, store_last, store_meta}
  ));
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ));
  a_frag_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && !frag_ready |=> frag_valid && $stable(
      frag_data
  ));

  // axi4-stream stability, inputs
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid && $stable(
      {rx_data, rx_keep, rx_last}
  ));
  a_verdict_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_ready |=> verdict_valid && $stable(
      verdict
  ));

  // re-read answered after exactly two cycles
  a_reread_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      reread_valid && reread_ready |-> ##2 reread_rsp_valid);
  a_reread_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) reread_rsp_valid |-> $past(
      reread_valid && reread_ready, 2
  ));
  a_frag_no_reread :
  assert property (@(posedge clk) !frag_reread_ready);

  // slot table occupancy
  logic [PORT_SLOT_W:0] slots_used;

  assign slots_used = slot_tail - slot_head;

  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= PORT_SLOTS[PORT_SLOT_W:0]);

  // slot numbers on the ports stay within the port's table
  a_commit_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> commit_slot < PORT_SLOTS[PORT_SLOT_W:0]);
  a_verdict_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict.slot < PORT_SLOTS[PORT_SLOT_W:0]);
  a_reread_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      reread_valid |-> reread_slot < PORT_SLOTS[PORT_SLOT_W:0]);

  // slot life: descriptor, verdict, read-out
  logic [PORT_SLOTS-1:0] is_pipe;
  logic [PORT_SLOTS-1:0] is_bypass;
  logic [PORT_SLOTS-1:0] desc_sent;
  logic [PORT_SLOTS-1:0] verdict_seen;
  logic [PORT_SLOTS-1:0] read_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_pipe <= '0;
      is_bypass <= '0;
      desc_sent <= '0;
      verdict_seen <= '0;
      read_out <= '0;
    end else begin
      if (reserve_valid) begin
        is_pipe[reserve_slot] <= 1'b0;
        is_bypass[reserve_slot] <= 1'b0;
        desc_sent[reserve_slot] <= 1'b0;
        verdict_seen[reserve_slot] <= 1'b0;
        read_out[reserve_slot] <= 1'b0;
      end
      if (commit_valid) begin
        is_pipe[port_slot_t'(commit_slot)] <= commit_kind == SLOT_PIPE;
        is_bypass[port_slot_t'(commit_slot)] <= commit_kind == SLOT_BYPASS
            || commit_kind == SLOT_FRAG;
      end
      if (desc_valid && desc_ready) begin
        desc_sent[port_slot_t'(desc_data.slot)] <= 1'b1;
      end
      if (verdict_valid && verdict_ready) begin
        verdict_seen[port_slot_t'(verdict.slot)] <= 1'b1;
      end
      if (done_valid) begin
        read_out[done_slot] <= 1'b1;
      end
    end
  end

  a_verdict_for_sent_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_ready |-> is_pipe[port_slot_t'(verdict.slot)]
      && desc_sent[port_slot_t'(verdict.slot)] && !verdict_seen[port_slot_t'(verdict.slot)]);
  a_no_readout_before_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (is_pipe[done_slot] && verdict_seen[done_slot]) || is_bypass[done_slot]);
  a_readout_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !read_out[done_slot]);
  a_reread_sent_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      reread_valid |-> is_pipe[port_slot_t'(reread_slot)] && desc_sent[port_slot_t'(reread_slot)]);
  a_desc_is_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> is_pipe[port_slot_t'(desc_data.slot)] && desc_data.frag.is_fragment == 1'b0);
  a_frag_is_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) frag_valid |-> frag_data.frag.is_fragment);

  // a payload beat without bytes only closes a stream
  a_cut_empty_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_valid && cut_keep == '0 |-> cut_last && (cut_meta.end_of_stream || cut_meta.abort));
  a_store_empty_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid && store_keep == '0 |-> store_last
      && (store_meta.end_of_stream || store_meta.abort));

endmodule

bind cro_parse cro_parse_chk u_cro_parse_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rx_valid         (rx.tvalid),
    .rx_ready         (rx.tready),
    .rx_data          (rx.tdata),
    .rx_keep          (rx.tkeep),
    .rx_last          (rx.tlast),
    .pt_valid         (pt.tvalid),
    .pt_ready         (pt.tready),
    .pt_data          (pt.tdata),
    .pt_keep          (pt.tkeep),
    .pt_last          (pt.tlast),
    .pt_user          (pt.tuser),
    .desc_valid       (desc.valid),
    .desc_ready       (desc.ready),
    .desc_data        (desc.desc),
    .reread_valid     (desc.reread_valid),
    .reread_ready     (desc.reread_ready),
    .reread_slot      (desc.reread_slot),
    .reread_rsp_valid (desc.reread_rsp_valid),
    .frag_valid       (frag.valid),
    .frag_ready       (frag.ready),
    .frag_data        (frag.desc),
    .frag_reread_ready(frag.reread_ready),
    .verdict_valid    (verdict.valid),
    .verdict_ready    (verdict.ready),
    .verdict          (verdict.verdict),
    .cut_valid        (cut.valid),
    .cut_ready        (cut.ready),
    .cut_data         (cut.data),
    .cut_keep         (cut.keep),
    .cut_last         (cut.last),
    .cut_meta         (cut.meta),
    .store_valid      (store.valid),
    .store_ready      (store.ready),
    .store_data       (store.data),
    .store_keep       (store.keep),
    .store_last       (store.last),
    .store_meta       (store.meta),
    .event_valid      (event_out.valid),
    .slot_head        (slot_head),
    .slot_tail        (slot_tail),
    .reserve_valid    (reserve_valid),
    .reserve_slot     (reserve_slot),
    .commit_valid     (commit_valid),
    .commit_kind      (commit.kind),
    .commit_slot      (commit.desc.slot),
    .done_valid       (done_valid),
    .done_slot        (done_slot)
);
