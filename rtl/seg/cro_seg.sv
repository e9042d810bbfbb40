module cro_seg
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int SEGMENTS = SEG_ENTRIES,
    parameter int SEQ_BITS = SEQ_W,
    parameter int LINES    = 32
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the unit reads only the dram bases
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cro_seg_if.seg       seg,
    cro_pay_if.sink      store    [PORTS],
    cro_buf_if.client    pool,
    cro_free_if.source   free,
    cro_drain_if.seg     drain    [LANES],
    cro_track_if.seg     track,
    cro_mem_rd_if.client array_rd,
    cro_mem_wr_if.client array_wr,
    cro_mem_rd_if.client store_rd [PORTS],
    cro_mem_wr_if.client store_wr [PORTS],
    cro_event_if.source  event_out
);

  // plan table between the two halves
  logic                   plan_read_valid;
  plan_t                  plan_read_plan;
  plan_head_t             plan_read_head;
  logic                   item_read_valid;
  item_index_t            item_read_index;
  plan_item_t             item_read_data;
  logic                   issued_valid;
  logic                   issued_ready;
  plan_t                  issued_plan;
  logic       [PLANS-1:0] plan_issued;
  plan_seq_t              plan_oldest;

  cro_event_if control_event ();
  cro_free_if control_free ();

  // datagram plans and the chains they free
  logic       [PORTS-1:0] gram_valid;
  logic       [PORTS-1:0] gram_ready;
  gram_job_t  [PORTS-1:0] gram_job;
  logic       chain_free_valid;
  logic       chain_free_ready;
  free_kind_e chain_free_kind;
  block_ptr_t chain_free_ptr;

  logic   store_event_valid;
  logic   store_event_ready;
  event_t store_event_data;

  cro_seg_ctrl #(
      .SEGMENTS(SEGMENTS),
      .SEQ_BITS(SEQ_BITS),
      .LINES   (LINES)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_seg_array (cfg.base_seg_array),
      .seg            (seg),
      .pool           (pool),
      .free           (control_free),
      .drain          (drain),
      .track          (track),
      .array_rd       (array_rd),
      .array_wr       (array_wr),
      .event_out      (control_event),
      .plan_read_valid(plan_read_valid),
      .plan_read_plan (plan_read_plan),
      .plan_read_head (plan_read_head),
      .item_read_valid(item_read_valid),
      .item_read_index(item_read_index),
      .item_read_data (item_read_data),
      .issued_valid   (issued_valid),
      .issued_ready   (issued_ready),
      .issued_plan    (issued_plan),
      .plan_issued    (plan_issued),
      .plan_oldest    (plan_oldest),
      .gram_valid     (gram_valid),
      .gram_ready     (gram_ready),
      .gram_job       (gram_job)
  );

  cro_seg_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .base_block_pool(cfg.base_block_pool),
      .base_link_table(cfg.base_link_table),
      .store          (store),
      .gram_valid     (gram_valid),
      .gram_ready     (gram_ready),
      .gram_job       (gram_job),
      .free_valid     (chain_free_valid),
      .free_ready     (chain_free_ready),
      .free_kind      (chain_free_kind),
      .free_ptr       (chain_free_ptr),
      .plan_read_valid(plan_read_valid),
      .plan_read_plan (plan_read_plan),
      .plan_read_head (plan_read_head),
      .item_read_valid(item_read_valid),
      .item_read_index(item_read_index),
      .item_read_data (item_read_data),
      .issued_valid   (issued_valid),
      .issued_ready   (issued_ready),
      .issued_plan    (issued_plan),
      .plan_issued    (plan_issued),
      .plan_oldest    (plan_oldest),
      .event_valid    (store_event_valid),
      .event_ready    (store_event_ready),
      .event_data     (store_event_data),
      .store_rd       (store_rd),
      .store_wr       (store_wr)
  );

  // Roots and arrays of the control half go first and chain frees take the cycles it leaves. A
  // chain free that was offered and not taken keeps the port, because a free must not change
  // while it waits.
  logic chain_held;
  logic chain_pick;

  assign chain_pick = chain_free_valid && (chain_held || !control_free.valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_held <= 1'b0;
    end else begin
      chain_held <= chain_pick && !free.ready;
    end
  end

  assign free.valid         = control_free.valid || chain_free_valid;
  assign free.kind          = chain_pick ? chain_free_kind : control_free.kind;
  assign free.ptr           = chain_pick ? chain_free_ptr : control_free.ptr;
  assign control_free.ready = free.ready && !chain_pick;
  assign chain_free_ready   = free.ready && chain_pick;

  // the control half has no ready, so its events go first and the store engine waits
  assign store_event_ready     = !control_event.valid;
  assign event_out.valid       = control_event.valid || store_event_valid;
  assign event_out.event_data  = control_event.valid ? control_event.event_data : store_event_data;

endmodule
