module cro_buf_stage_chk
  import cro_buf_pkg::*;
#(
    parameter  int PTR_W   = 23,
    parameter  int DEPTH   = 96,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [RESERVERS-1:0][COUNT_W-1:0] owed,
    input logic [RESERVERS-1:0][COUNT_W-1:0] held,
    input logic [RESERVERS-1:0]              push,
    input logic [RESERVERS-1:0]              push_ready,
    input logic [RESERVERS-1:0]              pop,
    input logic [RESERVERS-1:0]              staged,
    input logic                              alloc_valid,
    input logic                              alloc_ready
);

  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    // a pointer is presented in every cycle its pop is asserted
    a_pop_staged :
    assert property (@(posedge clk) disable iff (!rst_n) pop[c] |-> staged[c]);

    // numbers go only to a client that is owed them, into room reserved at the decision
    a_push_owed :
    assert property (@(posedge clk) disable iff (!rst_n) push[c] |-> owed[c] != '0);
    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) push[c] |-> push_ready[c]);
    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held[c] <= COUNT_W'(DEPTH));
  end

  // the stack output is not dropped once offered to a client
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push));
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready |-> push != '0);

endmodule

bind cro_buf_stage cro_buf_stage_chk #(
    .PTR_W(PTR_W),
    .DEPTH(DEPTH)
) u_cro_buf_stage_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .owed       (owed),
    .held       (held),
    .push       (push),
    .push_ready (push_ready),
    .pop        (pop),
    .staged     (staged),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready)
);
