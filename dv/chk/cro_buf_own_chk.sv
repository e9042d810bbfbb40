module cro_buf_own_chk
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter  int         PTR_W   = 4,
    parameter  int         COUNT_W = 4,
    parameter  int         STAGE_W = 4,
    parameter  free_kind_e KIND    = FREE_BLOCK,
    localparam int         NUMBERS = 1 << PTR_W,
    localparam int         TALLY_W = PTR_W + 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     open,
    input  logic       [       PTR_W:0]              size,
    input  logic       [       PTR_W:0]              free_count,
    input  logic       [ RESERVERS-1:0]              pop,
    input  block_ptr_t [ RESERVERS-1:0]              ptr,
    input  logic       [ RESERVERS-1:0][STAGE_W-1:0] stage_held,
    input  logic       [ RESERVERS-1:0]              granted,
    input  logic       [ RESERVERS-1:0][COUNT_W-1:0] granted_count,
    input  logic       [ RESERVERS-1:0]              decide,
    input  logic                                     decide_ok,
    input  logic       [ RESERVERS-1:0][COUNT_W-1:0] request_count,
    input  logic       [FREE_PORTS-1:0]              free_valid,
    input  logic       [FREE_PORTS-1:0]              free_ready,
    input  free_kind_e [FREE_PORTS-1:0]              free_kind,
    input  block_ptr_t [FREE_PORTS-1:0]              free_ptr,
    input  logic                                     stack_valid,
    input  logic                                     stack_ready,
    input  logic       [     PTR_W-1:0]              stack_ptr,
    output logic       [ RESERVERS-1:0]              due
);

  // the flags are cleared once per reset, not in every reset cycle, to keep full-size pools fast
  logic                               held           [NUMBERS];
  logic                               freeing        [NUMBERS];
  logic                               cleared = 1'b0;
  logic [ RESERVERS-1:0]              pop_held;
  logic [ RESERVERS-1:0]              pop_freeing;
  logic                               stack_freeing;
  logic [   TALLY_W-1:0]              held_total;
  logic [   TALLY_W-1:0]              freeing_total;
  logic [ RESERVERS-1:0][TALLY_W-1:0] reserved;
  logic [ RESERVERS-1:0][TALLY_W-1:0] pops_left;
  logic [FREE_PORTS-1:0]              port_fire;
  logic                               stack_fire;
  logic [   TALLY_W-1:0]              freed_now;
  logic [   TALLY_W-1:0]              popped_now;
  logic [   COUNT_W-1:0]              decided_count;

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_port
    assign port_fire[p] = free_valid[p] && free_ready[p] && free_kind[p] == KIND;
  end

  assign stack_fire    = stack_valid && stack_ready;
  assign decided_count = request_count[decide[1]];

  always_comb begin
    freed_now  = '0;
    popped_now = '0;
    for (int p = 0; p < FREE_PORTS; p++) begin
      freed_now = freed_now + TALLY_W'(port_fire[p]);
    end
    for (int c = 0; c < RESERVERS; c++) begin
      popped_now = popped_now + TALLY_W'(pop[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < RESERVERS; c++) begin
      pop_held[c]    = ptr[c] < NUMBERS && held[ptr[c][PTR_W-1:0]];
      pop_freeing[c] = ptr[c] < NUMBERS && freeing[ptr[c][PTR_W-1:0]];
    end
    stack_freeing = freeing[stack_ptr];
  end

  always_ff @(posedge clk) begin
    cleared <= !rst_n;
    if (!rst_n && !cleared) begin
      for (int n = 0; n < NUMBERS; n++) begin
        held[n]    <= 1'b0;
        freeing[n] <= 1'b0;
      end
    end
    if (!rst_n) begin
      held_total    <= '0;
      freeing_total <= '0;
      reserved      <= '0;
      pops_left     <= '0;
    end else begin
      for (int c = 0; c < RESERVERS; c++) begin
        if (pop[c] && ptr[c] < NUMBERS) begin
          held[ptr[c][PTR_W-1:0]] <= 1'b1;
        end
        reserved[c] <= reserved[c] +
            ((decide[c] && decide_ok) ? TALLY_W'(request_count[c]) : '0) - TALLY_W'(pop[c]);
        pops_left[c] <= pops_left[c] + (granted[c] ? TALLY_W'(granted_count[c]) : '0) -
            TALLY_W'(pop[c]);
      end
      for (int p = 0; p < FREE_PORTS; p++) begin
        if (port_fire[p] && free_ptr[p] < NUMBERS) begin
          held[free_ptr[p][PTR_W-1:0]]    <= 1'b0;
          freeing[free_ptr[p][PTR_W-1:0]] <= 1'b1;
        end
      end
      if (stack_fire) begin
        freeing[stack_ptr] <= 1'b0;
      end
      held_total    <= held_total + popped_now - freed_now;
      freeing_total <= freeing_total + freed_now - TALLY_W'(stack_fire);
    end
  end

  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    assign due[c] = pops_left[c] != '0;

    // a number is handed out only while no client holds it
    a_pop_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[c] |-> int'(ptr[c]) < int'(size) && !pop_held[c] && !pop_freeing[c] &&
        (!pop[RESERVERS-1-c] || ptr[0] != ptr[1]));

    // staging queues hold reserved numbers only, and grants never exceed reservations
    a_stage_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        open |-> TALLY_W'(stage_held[c]) == reserved[c]);
    a_granted_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) pops_left[c] <= reserved[c]);
  end

  // frees reach the stack once each
  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) stack_fire |-> stack_freeing);

  // every number is free, reserved, held or on its way back
  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> TALLY_W'(free_count) + held_total + freeing_total + reserved[0] + reserved[1] ==
      TALLY_W'(size));

  // a refusal takes nothing and a grant takes exactly the request
  a_take_exact :
  assert property (@(posedge clk) disable iff (!rst_n) open && decide != '0 |=> free_count == $past(
      free_count
  ) + (PTR_W + 1)'($past(
      stack_fire
  )) - ($past(
      decide_ok
  ) ? (PTR_W + 1)'($past(
      decided_count
  )) : '0));

endmodule
