module cro_buf_proof_kind
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter  int         PTR_W   = 4,
    parameter  int         COUNT_W = 4,
    parameter  int         STAGE_W = 4,
    parameter  free_kind_e KIND    = FREE_BLOCK,
    parameter  int         DEPTH   = 8,
    localparam int         SLOT_W  = $clog2(DEPTH),
    localparam int         ENTRY_W = 2 + BLOCK_PTR_W,
    localparam int         NUMBERS = 1 << PTR_W,
    localparam int         TALLY_W = PTR_W + 4
) (
    input logic clk,
    input logic live,
    input logic open,
    input logic [PTR_W:0] size,
    input logic [PTR_W:0] free_count,

    input logic       [RESERVERS-1:0]              pop,
    input block_ptr_t [RESERVERS-1:0]              ptr,
    input logic       [RESERVERS-1:0]              staged,
    input logic       [RESERVERS-1:0][STAGE_W-1:0] stage_held,
    input logic       [RESERVERS-1:0]              granted,
    input logic       [RESERVERS-1:0][COUNT_W-1:0] granted_count,
    input logic       [RESERVERS-1:0]              decide,
    input logic                                    decide_ok,
    input logic       [RESERVERS-1:0][COUNT_W-1:0] request_count,

    input logic       [FREE_PORTS-1:0] free_valid,
    input logic       [FREE_PORTS-1:0] free_ready,
    input free_kind_e [FREE_PORTS-1:0] free_kind,
    input block_ptr_t [FREE_PORTS-1:0] free_ptr,

    input logic             stack_valid,
    input logic             stack_ready,
    input logic [PTR_W-1:0] stack_ptr,

    input logic             init,
    input logic             alloc_valid,
    input logic             alloc_ready,
    input logic [PTR_W-1:0] alloc_ptr,

    input logic [     DEPTH-1:0][  PTR_W-1:0] queue0,
    input logic [     DEPTH-1:0][  PTR_W-1:0] queue1,
    input logic [ RESERVERS-1:0][ SLOT_W-1:0] queue_rd,
    input logic [ RESERVERS-1:0][ SLOT_W-1:0] queue_wr,
    input logic [ RESERVERS-1:0][STAGE_W-1:0] queue_count,
    input logic [ RESERVERS-1:0]              queue_full,
    input logic [ RESERVERS-1:0][STAGE_W-1:0] owed,
    input logic [FREE_PORTS-1:0]              skid_out_valid,
    input logic [FREE_PORTS-1:0][ENTRY_W-1:0] skid_out_data,
    input logic [FREE_PORTS-1:0]              skid_valid,
    input logic [FREE_PORTS-1:0][ENTRY_W-1:0] skid_data
);

  logic [NUMBERS-1:0] held = '0;
  logic [NUMBERS-1:0] freeing = '0;
  logic [NUMBERS-1:0] reused = '0;
  logic [RESERVERS-1:0][TALLY_W-1:0] reserved = '0;
  logic [RESERVERS-1:0][TALLY_W-1:0] pops_left = '0;

  logic [FREE_PORTS-1:0] port_kind;
  logic [FREE_PORTS-1:0] port_fire;
  logic stack_fire;
  logic [TALLY_W-1:0] held_total;
  logic [TALLY_W-1:0] freeing_total;
  logic [TALLY_W-1:0] balance;
  logic [TALLY_W-1:0] held_count = '0;
  logic [TALLY_W-1:0] freeing_count = '0;
  logic [TALLY_W-1:0] popped_now;
  logic [TALLY_W-1:0] freed_now;
  logic [RESERVERS-1:0] pop_ok;
  logic [FREE_PORTS-1:0] free_ok;
  logic [RESERVERS-1:0] stage_ok;

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_port
    assign port_kind[p] = free_valid[p] && (free_kind[p] == KIND);
    assign port_fire[p] = port_kind[p] && free_ready[p];
  end

  assign stack_fire = stack_valid && stack_ready;

  // numbers held by clients and numbers between a free port and the stack
  always_ff @(posedge clk) begin
    if (!live) begin
      held    <= '0;
      freeing <= '0;
      reused  <= '0;
    end else begin
      for (int c = 0; c < RESERVERS; c++) begin
        if (pop[c] && ptr[c] < NUMBERS) begin
          held[ptr[c][PTR_W-1:0]] <= 1'b1;
        end
      end
      for (int p = 0; p < FREE_PORTS; p++) begin
        if (port_fire[p] && free_ptr[p] < NUMBERS) begin
          held[free_ptr[p][PTR_W-1:0]]    <= 1'b0;
          freeing[free_ptr[p][PTR_W-1:0]] <= 1'b1;
          reused[free_ptr[p][PTR_W-1:0]]  <= 1'b1;
        end
      end
      if (stack_fire) begin
        freeing[stack_ptr] <= 1'b0;
      end
    end
  end

  // reserved at the decision, granted at the answer, both spent by pops
  always_ff @(posedge clk) begin
    for (int c = 0; c < RESERVERS; c++) begin
      if (!live) begin
        reserved[c]  <= '0;
        pops_left[c] <= '0;
      end else begin
        reserved[c] <= reserved[c] +
            ((decide[c] && decide_ok) ? TALLY_W'(request_count[c]) : '0) - TALLY_W'(pop[c]);
        pops_left[c] <= pops_left[c] + (granted[c] ? TALLY_W'(granted_count[c]) : '0) -
            TALLY_W'(pop[c]);
      end
    end
  end

  always_comb begin
    held_total    = '0;
    freeing_total = '0;
    for (int n = 0; n < NUMBERS; n++) begin
      held_total    = held_total + TALLY_W'(held[n]);
      freeing_total = freeing_total + TALLY_W'(freeing[n]);
    end
    popped_now = TALLY_W'(pop[0]) + TALLY_W'(pop[1]);
    freed_now  = '0;
    for (int p = 0; p < FREE_PORTS; p++) begin
      freed_now = freed_now + TALLY_W'(port_fire[p]);
    end
    balance = TALLY_W'(free_count) + held_count + freeing_count + reserved[0] + reserved[1];
  end

  // running counts, so the balance needs no counting over the flags
  always_ff @(posedge clk) begin
    if (!live) begin
      held_count    <= '0;
      freeing_count <= '0;
    end else begin
      held_count    <= held_count + popped_now - freed_now;
      freeing_count <= freeing_count + freed_now - TALLY_W'(stack_fire);
    end
  end

  // client behaviour
  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    m_pop_granted :
    assume property (@(posedge clk) !live || !pop[c] || pops_left[c] != '0);
  end

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_free
    logic clash;

    always_comb begin
      clash = 1'b0;
      for (int q = 0; q < FREE_PORTS; q++) begin
        if (q != p && port_kind[q] && free_ptr[q] == free_ptr[p]) begin
          clash = 1'b1;
        end
      end
    end

    assign free_ok[p] = free_ptr[p] < NUMBERS && held[free_ptr[p][PTR_W-1:0]] && !clash;

    m_free_held :
    assume property (@(posedge clk) !live || !port_kind[p] || free_ok[p]);
  end

  // ownership
  for (genvar c = 0; c < RESERVERS; c++) begin : g_pop
    assign pop_ok[c] = ptr[c] < block_ptr_t'(size) && !held[ptr[c][PTR_W-1:0]] &&
        !freeing[ptr[c][PTR_W-1:0]] && (!pop[RESERVERS-1-c] || ptr[0] != ptr[1]);
    assign stage_ok[c] = TALLY_W'(stage_held[c]) == reserved[c] &&
        TALLY_W'(queue_count[c]) + TALLY_W'(owed[c]) <= TALLY_W'(DEPTH);

`ifdef CRO_PROOF_OWNERSHIP
    a_pop_unheld :
    assert property (@(posedge clk) !live || !pop[c] || pop_ok[c]);
`endif
`ifdef CRO_PROOF_STAGING
    a_pop_staged :
    assert property (@(posedge clk) !live || !pop[c] || staged[c]);
    a_stage_reserved :
    assert property (@(posedge clk) !live || !open || stage_ok[c]);
    a_granted_reserved :
    assert property (@(posedge clk) !live || pops_left[c] <= reserved[c]);
`endif
  end

`ifdef CRO_PROOF_OWNERSHIP
  // numbers the stack holds, so it can hand out only those
  logic [NUMBERS-1:0] in_stack;
  logic [TALLY_W-1:0] stack_count;

  always_ff @(posedge clk) begin
    if (!live || init) begin
      for (int n = 0; n < NUMBERS; n++) begin
        in_stack[n] <= n < size;
      end
      stack_count <= TALLY_W'(size);
    end else begin
      stack_count <= stack_count - TALLY_W'(alloc_valid && alloc_ready) + TALLY_W'(stack_fire);
      if (alloc_valid && alloc_ready) begin
        in_stack[alloc_ptr] <= 1'b0;
      end
      if (stack_fire) begin
        in_stack[stack_ptr] <= 1'b1;
      end
    end
  end

  logic stack_ok;

  assign stack_ok = !init && in_stack[alloc_ptr];

`ifdef CRO_PROOF_CUT
  // the stack is cut out, so its contract and the staging results proved apart are assumed
  m_stack_alloc :
  assume property (@(posedge clk) !live || !alloc_valid || stack_ok);
  for (genvar c = 0; c < RESERVERS; c++) begin : g_assumed
    m_pop_staged :
    assume property (@(posedge clk) !live || !pop[c] || staged[c]);
    m_stage_reserved :
    assume property (@(posedge clk) !live || !open || stage_ok[c]);
  end

  // lemmas for induction: each number sits in exactly one place
  logic [   NUMBERS-1:0]            in_skid;
  logic [   TALLY_W-1:0]            stack_total;
  logic [ RESERVERS-1:0]            queue_ok;
  logic [FREE_PORTS-1:0]            skid_ok;
  logic                             places_ok;
  logic [ RESERVERS-1:0][DEPTH-1:0] slot_used;

  for (genvar c = 0; c < RESERVERS; c++) begin : g_slot
    for (genvar i = 0; i < DEPTH; i++) begin : g_used
      logic [SLOT_W-1:0] offset;

      assign offset = SLOT_W'(i) - queue_rd[c];
      assign slot_used[c][i] = queue_full[c] || STAGE_W'(offset) < queue_count[c];
    end
  end

  // at most one place per number, as a chain of flags because counting is slow for the solvers
  always_comb begin
    logic seen;
    logic twice;
    logic skid_hit;
    logic here;

    places_ok   = 1'b1;
    stack_total = '0;
    for (int n = 0; n < NUMBERS; n++) begin
      seen     = in_stack[n];
      twice    = in_stack[n] && held[n];
      seen     = seen || held[n];
      skid_hit = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        here  = slot_used[0][i] && queue0[i] == PTR_W'(n);
        twice = twice || (seen && here);
        seen  = seen || here;
        here  = slot_used[1][i] && queue1[i] == PTR_W'(n);
        twice = twice || (seen && here);
        seen  = seen || here;
      end
      for (int p = 0; p < FREE_PORTS; p++) begin
        here     = skid_out_valid[p] && skid_out_data[p] == ENTRY_W'({KIND, BLOCK_PTR_W'(n)});
        twice    = twice || (seen && here);
        seen     = seen || here;
        skid_hit = skid_hit || here;
        here     = skid_valid[p] && skid_data[p] == ENTRY_W'({KIND, BLOCK_PTR_W'(n)});
        twice    = twice || (seen && here);
        seen     = seen || here;
        skid_hit = skid_hit || here;
      end
      in_skid[n]  = skid_hit;
      places_ok   = places_ok && !twice && seen == (n < size) && freeing[n] == skid_hit;
      stack_total = stack_total + TALLY_W'(in_stack[n]);
    end
  end

  for (genvar c = 0; c < RESERVERS; c++) begin : g_queue
    assign queue_ok[c] = queue_count[c] <= STAGE_W'(DEPTH) &&
        staged[c] == (queue_count[c] != '0) && queue_full[c] == (queue_count[c] == STAGE_W'(DEPTH)) &&
        queue_wr[c] == SLOT_W'(32'(queue_rd[c]) + 32'(queue_count[c]));
  end

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_skid
    assign skid_ok[p] = (!skid_valid[p] || skid_out_valid[p]) &&
        (!skid_out_valid[p] || skid_out_data[p][ENTRY_W-1-:2] != KIND ||
         skid_out_data[p][BLOCK_PTR_W-1:0] < NUMBERS) &&
        (!skid_valid[p] || skid_data[p][ENTRY_W-1-:2] != KIND ||
         skid_data[p][BLOCK_PTR_W-1:0] < NUMBERS);
  end

  logic [NUMBERS-1:0] all_free;

  always_comb begin
    for (int n = 0; n < NUMBERS; n++) begin
      all_free[n] = n < size;
    end
  end

  a_closed :
  assert property (@(posedge clk) !live || open || (held == '0 && freeing == '0 &&
      reserved == '0 && pops_left == '0 && queue_count == '0 && owed == '0 &&
      skid_out_valid == '0 && in_stack == all_free && free_count == size &&
      held_count == '0 && freeing_count == '0 &&
      stack_count == TALLY_W'(size)));

  a_ranges :
  assert property (@(posedge clk) !live || (free_count <= size &&
      held_count <= TALLY_W'(size) && freeing_count <= TALLY_W'(size) &&
      reserved[0] <= TALLY_W'(size) && reserved[1] <= TALLY_W'(size)));

  a_places :
  assert property (@(posedge clk) !live || places_ok);
  a_queues :
  assert property (@(posedge clk) !live || queue_ok == '1);
  a_skids :
  assert property (@(posedge clk) !live || skid_ok == '1);
  a_stack_balance :
  assert property (@(posedge clk) !live || !open ||
      TALLY_W'(free_count) + TALLY_W'(owed[0]) + TALLY_W'(owed[1]) == stack_count);
  a_stack_count :
  assert property (@(posedge clk) !live || stack_count == stack_total);
`else
  a_stack_alloc :
  assert property (@(posedge clk) !live || !alloc_valid || stack_ok);
`endif
`endif

`ifdef CRO_PROOF_OWNERSHIP
  a_free_once :
  assert property (@(posedge clk) !live || !stack_fire || freeing[stack_ptr]);
  a_balance :
  assert property (@(posedge clk) !live || !open || balance == TALLY_W'(size));
  a_counts :
  assert property (@(posedge clk) !live || (held_count == held_total &&
      freeing_count == freeing_total));
`endif

  // a refusal takes nothing and a grant takes exactly the request
  logic               last_decide = 1'b0;
  logic               last_ok;
  logic [    PTR_W:0] last_count;
  logic               last_freed;
  logic [COUNT_W-1:0] last_request;

  always_ff @(posedge clk) begin
    last_decide  <= live && open && decide != '0;
    last_ok      <= decide_ok;
    last_count   <= free_count;
    last_freed   <= stack_fire;
    last_request <= request_count[decide[1]];
  end

  logic take_ok;

  assign take_ok = !last_decide || free_count == last_count + (PTR_W + 1)'(last_freed) -
      (last_ok ? (PTR_W + 1)'(last_request) : '0);

`ifdef CRO_PROOF_COUNTS
  a_take_exact :
  assert property (@(posedge clk) !live || take_ok);
`elsif CRO_PROOF_CUT
  m_take_exact :
  assume property (@(posedge clk) !live || take_ok);
`endif

`ifdef CRO_PROOF_OWNERSHIP
  // a number handed out again after its free, and the kind run dry
  c_reuse :
  cover property (@(posedge clk) live && pop[0] && reused[ptr[0][PTR_W-1:0]]);
  c_empty :
  cover property (@(posedge clk) live && open && size == (PTR_W + 1)'(NUMBERS) && free_count == '0);
`endif

endmodule
