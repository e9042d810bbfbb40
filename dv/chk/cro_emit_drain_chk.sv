module cro_emit_drain_chk
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pop_valid,
    input logic                          pop_ready,
    input drain_t                        pop,
    input logic                          done_valid,
    input logic                          done_ready,
    input ctl_req_t                      done_req,
    input logic                          free_valid,
    input logic                          free_ready,
    input free_kind_e                    free_kind,
    input block_ptr_t                    free_ptr,
    input logic                          rd_valid,
    input logic                          rd_ready,
    input mem_addr_t                     rd_addr,
    input mem_beats_t                    rd_beats,
    input mem_tag_t                      rd_tag,
    input slot_state_e [DRAIN_SLOTS-1:0] slot_state,
    input flow_id_t    [DRAIN_SLOTS-1:0] slot_flow_id,
    input logic        [DRAIN_SLOTS-1:0] slot_dir,
    input logic        [DRAIN_SLOTS-1:0] slot_closing,
    input logic        [DRAIN_SLOTS-1:0] slot_done_sent,
    input pending_t    [DRAIN_SLOTS-1:0] slot_pending,
    input logic        [DRAIN_SLOTS-1:0] extend_hit,
    input logic        [DRAIN_SLOTS-1:0] finish_hit,
    input logic                          beat_pop,
    input logic                          beat_valid
);

  // nothing offered or accepted in reset
  a_pop_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pop_ready);
  a_done_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !done_valid);
  a_read_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rd_valid);
  a_free_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !free_valid);

  // handshakes hold their payload
  m_pop_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop
  ));
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_req
  ));
  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_kind
  ) && $stable(
      free_ptr
  ));
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ) && $stable(
      rd_beats
  ) && $stable(
      rd_tag
  ));

  // reads stay inside one 256-byte block and start on a beat
  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (rd_addr[5:0] == '0) && ({1'b0, rd_addr[7:6]} + {1'b0, rd_beats} <= 3'd3));

  a_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_req.source == SOURCE_DRAIN);
  a_free_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (free_kind == FREE_BLOCK) || (free_kind == FREE_NODE));

  // an extension or finish names at most one slot, and a finish follows a done report
  a_extend_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(extend_hit));
  a_finish_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(finish_hit));
  m_finish_after_done :
  assume property (@(posedge clk) disable iff (!rst_n) (finish_hit & ~slot_done_sent) == '0);

  // one slot per direction, the stop pieces in flight never wrap
  logic unique_ok;
  logic pending_ok;

  always_comb begin
    unique_ok  = 1'b1;
    pending_ok = 1'b1;
    for (int a = 0; a < DRAIN_SLOTS; a++) begin
      if (int'(slot_pending[a]) > PENDING_MAX) begin
        pending_ok = 1'b0;
      end
      for (int b = a + 1; b < DRAIN_SLOTS; b++) begin
        if ((slot_state[a] != SLOT_FREE) && (slot_state[b] != SLOT_FREE) && !slot_closing[a]
            && !slot_closing[b] && (slot_flow_id[a] == slot_flow_id[b])
            && (slot_dir[a] == slot_dir[b])) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  m_one_drain_per_direction :
  assume property (@(posedge clk) disable iff (!rst_n) unique_ok);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_ok);
  a_pop_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_pop |-> beat_valid);

endmodule

bind cro_emit_drain cro_emit_drain_chk u_cro_emit_drain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop_valid     (drain.pop_valid),
    .pop_ready     (drain.pop_ready),
    .pop           (drain.pop),
    .done_valid    (done.valid),
    .done_ready    (done.ready),
    .done_req      (done.req),
    .free_valid    (free.valid),
    .free_ready    (free.ready),
    .free_kind     (free.kind),
    .free_ptr      (free.ptr),
    .rd_valid      (mem_rd.req_valid),
    .rd_ready      (mem_rd.req_ready),
    .rd_addr       (mem_rd.req_addr),
    .rd_beats      (mem_rd.req_beats),
    .rd_tag        (mem_rd.req_tag),
    .slot_state    (slot_state),
    .slot_flow_id  (slot_flow_id),
    .slot_dir      (slot_dir),
    .slot_closing  (slot_closing),
    .slot_done_sent(slot_done_sent),
    .slot_pending  (slot_pending),
    .extend_hit    (extend_hit),
    .finish_hit    (finish_hit),
    .beat_pop      (beat_pop),
    .beat_valid    (beat_valid)
);
