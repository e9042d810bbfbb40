module cro_seg_plan_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             issued_valid,
    input logic             issued_ready,
    input plan_t            issued_plan,
    input logic [PLANS-1:0] plan_issued,
    input plan_seq_t        plan_oldest,
    input plan_seq_t        next_plan,
    input logic             alloc_valid,
    input logic             alloc_ready,
    input logic             head_valid,
    input logic             report_valid,
    input logic             report_ready
);

  plan_seq_t age;

  assign age = {1'b0, issued_plan - plan_oldest[PLAN_W-1:0]};

  // a report names a plan that is allocated and not yet reported
  a_report_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_valid && issued_ready |-> !plan_issued[issued_plan] &&
      age < next_plan - plan_oldest);

  // the ring never holds more than its entries
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_plan - plan_oldest <= plan_seq_t'(PLANS));

  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> alloc_valid);
  a_report_held :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && !report_ready |=> report_valid);
  a_head_not_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_valid && alloc_valid));

endmodule

bind cro_seg_plan cro_seg_plan_chk u_cro_seg_plan_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .issued_valid(issued_valid),
    .issued_ready(issued_ready),
    .issued_plan (issued_plan),
    .plan_issued (plan_issued),
    .plan_oldest (plan_oldest),
    .next_plan   (next_plan),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .head_valid  (head_valid),
    .report_valid(report_valid),
    .report_ready(report_ready)
);
