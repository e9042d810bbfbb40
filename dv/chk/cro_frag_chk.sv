module cro_frag_chk
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic                         req_ready,
    input ctl_req_t                     req,
    input desc_t                        req_desc,
    input logic                         reserve_valid,
    input logic                         reserve_ready,
    input logic        [           5:0] reserve_blocks,
    input logic        [           2:0] reserve_nodes,
    input logic                         free_valid,
    input logic                         free_ready,
    input block_ptr_t                   free_ptr,
    input logic                         wr_valid,
    input logic                         wr_ready,
    input mem_addr_t                    wr_addr,
    input data_t                        wr_data,
    input keep_t                        wr_strb,
    input logic                         rd_valid,
    input logic                         rd_ready,
    input mem_addr_t                    rd_addr,
    input logic                         commit,
    input desc_index_t                  commit_index,
    input logic        [     UNITS-1:0] commit_coverage,
    input logic        [    UNIT_W-1:0] commit_units,
    input logic                         accept,
    input logic        [     UNITS-1:0] accept_old,
    input logic        [     UNITS-1:0] accept_mask,
    input logic                         release_index,
    input desc_index_t                  release_desc,
    input logic                         pay_take,
    input logic        [           7:0] pay_plan,
    input slot_t                        desc_slot,
    input logic                         take,
    input logic                         sweep_issue,
    input logic        [DESC_CACHE-1:0] cache_valid,
    input desc_index_t [DESC_CACHE-1:0] cache_index,
    input logic                         cache_hit,
    input logic                         cache_evict,
    input logic                         sweep_kept
);

  // the timeout sweep visits one table position between two fragments
  logic sweep_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_owed <= 1'b0;
    end else if (take) begin
      sweep_owed <= 1'b1;
    end else if (sweep_issue) begin
      sweep_owed <= 1'b0;
    end
  end

  a_sweep_between_fragments :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !sweep_owed);

  // request slot, reservations, frees and dram requests hold until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ) && $stable(
      req_desc
  ));
  a_req_source :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req.source == SOURCE_FRAG);
  a_reserve_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid && !reserve_ready |=> reserve_valid && $stable(
      reserve_blocks
  ) && $stable(
      reserve_nodes
  ));
  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> reserve_blocks <= 6'd39 && reserve_nodes <= 3'd2);
  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_ptr
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ) && $stable(
      wr_strb
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));

  // the payload taken belongs to the descriptor being handled
  a_pay_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pay_take |-> pay_plan == desc_slot);

  // an accepted fragment covers only units not yet received
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (accept_old & accept_mask) == '0);

  // coverage of a datagram only grows until its descriptor is released, and its unit count
  // matches the bitmap
  logic [DESCRIPTORS-1:0] known;
  logic [UNITS-1:0] shadow[DESCRIPTORS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else begin
      if (commit) begin
        known[commit_index] <= 1'b1;
      end
      if (release_index) begin
        known[release_desc] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      shadow[commit_index] <= commit_coverage;
    end
  end

  a_coverage_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && known[commit_index] |-> (shadow[commit_index] & ~commit_coverage) == '0);
  a_coverage_count :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> 32'(commit_units) == $countones(
      commit_coverage
  ));

  // a descriptor is cached at most once, and only while its datagram is held
  for (genvar e = 0; e < DESC_CACHE; e++) begin : g_cache
    a_cache_held :
    assert property (@(posedge clk) disable iff (!rst_n) cache_valid[e] |-> known[cache_index[e]]);
    for (genvar f = e + 1; f < DESC_CACHE; f++) begin : g_other
      a_cache_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(cache_valid[e] && cache_valid[f] && cache_index[e] == cache_index[f]));
    end
  end

  // descriptor cache and sweep
  c_cache_hit :
  cover property (@(posedge clk) disable iff (!rst_n) cache_hit);
  c_cache_evict :
  cover property (@(posedge clk) disable iff (!rst_n) cache_evict);
  c_sweep_kept :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_kept);

endmodule

bind cro_frag cro_frag_chk u_cro_frag_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req.valid),
    .req_ready      (req.ready),
    .req            (req.req),
    .req_desc       (req_desc),
    .reserve_valid  (frag_buf.reserve_valid),
    .reserve_ready  (frag_buf.reserve_ready),
    .reserve_blocks (frag_buf.reserve_blocks),
    .reserve_nodes  (frag_buf.reserve_nodes),
    .free_valid     (frag_free.valid),
    .free_ready     (frag_free.ready),
    .free_ptr       (frag_free.ptr),
    .wr_valid       (wr.req_valid),
    .wr_ready       (wr.req_ready),
    .wr_addr        (wr.req_addr),
    .wr_data        (wr.req_data),
    .wr_strb        (wr.req_strb),
    .rd_valid       (rd.req_valid),
    .rd_ready       (rd.req_ready),
    .rd_addr        (rd.req_addr),
    .commit         (store_now),
    .commit_index   (dindex),
    .commit_coverage(d.coverage),
    .commit_units   (d.head.unit_count),
    .accept         (state == S_UPDATE),
    .accept_old     (d.coverage),
    .accept_mask    (mask),
    .release_index  (state == S_REMOVE && tag_cmd_valid),
    .release_desc   (dindex),
    .pay_take       (write_pay_ready && in_pay_valid[port_sel]),
    .pay_plan       (in_pay_meta[port_sel].plan),
    .desc_slot      (fd.slot),
    .take           (take_desc),
    .sweep_issue    (tag_cmd_valid && state == S_SWEEP),
    .cache_valid    (cached_valid),
    .cache_index    (cached_index),
    .cache_hit      (state == S_FETCH && lookup_hit),
    .cache_evict    (state == S_EVICT && beat == '0 && wr.req_ready),
    .sweep_kept     (state == S_VERIFY && sweeping && !overdue)
);
