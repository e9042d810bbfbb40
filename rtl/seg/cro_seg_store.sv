module cro_seg_store
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  mem_addr_t                       base_block_pool,
    input  mem_addr_t                       base_link_table,
           cro_pay_if.sink                  store          [PORTS],
    // datagram plans of each port, read from their chains by its engine
    input  logic                [PORTS-1:0] gram_valid,
    output logic                [PORTS-1:0] gram_ready,
    input  gram_job_t           [PORTS-1:0] gram_job,
    output logic                            free_valid,
    input  logic                            free_ready,
    output free_kind_e                      free_kind,
    output block_ptr_t                      free_ptr,
    // plan table
    output logic                            plan_read_valid,
    output plan_t                           plan_read_plan,
    input  plan_head_t                      plan_read_head,
    output logic                            item_read_valid,
    output item_index_t                     item_read_index,
    input  plan_item_t                      item_read_data,
    output logic                            issued_valid,
    input  logic                            issued_ready,
    output plan_t                           issued_plan,
    input  logic                [PLANS-1:0] plan_issued,
    input  plan_seq_t                       plan_oldest,
    // EVENT_RETRANS_DIFFER of both ports
    output logic                            event_valid,
    input  logic                            event_ready,
    output event_t                          event_data,
           cro_mem_rd_if.client             store_rd       [PORTS],
           cro_mem_wr_if.client             store_wr       [PORTS]
);

  logic        [PORTS-1:0] head_valid;
  logic        [PORTS-1:0] head_ready;
  plan_t       [PORTS-1:0] head_plan;
  logic        [PORTS-1:0] head_rsp_valid;
  logic        [PORTS-1:0] item_valid;
  logic        [PORTS-1:0] item_ready;
  item_index_t [PORTS-1:0] item_index;
  logic        [PORTS-1:0] item_rsp_valid;
  logic        [PORTS-1:0] port_issued_valid;
  logic        [PORTS-1:0] port_issued_ready;
  plan_t       [PORTS-1:0] port_issued_plan;
  logic        [PORTS-1:0] port_event_valid;
  logic        [PORTS-1:0] port_event_ready;
  event_t      [PORTS-1:0] port_event_data;
  logic        [PORTS-1:0] port_free_valid;
  logic        [PORTS-1:0] port_free_ready;
  free_kind_e  [PORTS-1:0] port_free_kind;
  block_ptr_t  [PORTS-1:0] port_free_ptr;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    cro_seg_store_port u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .base_block_pool(base_block_pool),
        .base_link_table(base_link_table),
        .store          (store[p]),
        .gram_valid     (gram_valid[p]),
        .gram_ready     (gram_ready[p]),
        .gram_job       (gram_job[p]),
        .free_valid     (port_free_valid[p]),
        .free_ready     (port_free_ready[p]),
        .free_kind      (port_free_kind[p]),
        .free_ptr       (port_free_ptr[p]),
        .head_valid     (head_valid[p]),
        .head_ready     (head_ready[p]),
        .head_plan      (head_plan[p]),
        .head_rsp_valid (head_rsp_valid[p]),
        .head_rsp       (plan_read_head),
        .item_valid     (item_valid[p]),
        .item_ready     (item_ready[p]),
        .item_index     (item_index[p]),
        .item_rsp_valid (item_rsp_valid[p]),
        .item_rsp       (item_read_data),
        .issued_valid   (port_issued_valid[p]),
        .issued_ready   (port_issued_ready[p]),
        .issued_plan    (port_issued_plan[p]),
        .plan_issued    (plan_issued),
        .plan_oldest    (plan_oldest),
        .event_valid    (port_event_valid[p]),
        .event_ready    (port_event_ready[p]),
        .event_data     (port_event_data[p]),
        .rd             (store_rd[p]),
        .wr             (store_wr[p])
    );
  end

  // one head read, one item read, one report and one event a cycle, taken in turn
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] head_turn;
  logic [PORTS-1:0] item_turn;
  logic [PORTS-1:0] issued_turn;
  logic [PORTS-1:0] event_turn;
  logic [PORTS-1:0] free_turn;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_turn   <= '0;
      item_turn   <= '0;
      issued_turn <= '0;
      event_turn  <= '0;
      free_turn   <= '0;
    end else begin
      if (|head_valid) head_turn <= head_ready;
      if (|item_valid) item_turn <= item_ready;
      if (issued_valid && issued_ready) issued_turn <= port_issued_ready;
      if (event_valid && event_ready) event_turn <= port_event_ready;
      if (free_valid && free_ready) free_turn <= port_free_ready;
    end
  end

  function automatic logic [PORTS-1:0] pick(logic [PORTS-1:0] request, logic last_was_zero);
    if (request[0] && (!request[1] || !last_was_zero)) return 2'b01;
    if (request[1]) return 2'b10;
    return 2'b00;
  endfunction

  assign head_ready      = pick(head_valid, head_turn[0]);
  assign plan_read_valid = |head_valid;
  assign plan_read_plan  = head_ready[1] ? head_plan[1] : head_plan[0];

  assign item_ready      = pick(item_valid, item_turn[0]);
  assign item_read_valid = |item_valid;
  assign item_read_index = item_ready[1] ? item_index[1] : item_index[0];

  // answers come one cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_rsp_valid <= '0;
      item_rsp_valid <= '0;
    end else begin
      head_rsp_valid <= head_ready;
      item_rsp_valid <= item_ready;
    end
  end

  logic [PORTS-1:0] issued_pick;
  logic [PORTS-1:0] event_pick;

  assign issued_pick       = pick(port_issued_valid, issued_turn[0]);
  assign issued_valid      = |port_issued_valid;
  assign issued_plan       = issued_pick[1] ? port_issued_plan[1] : port_issued_plan[0];
  assign port_issued_ready = issued_pick & {PORTS{issued_ready}};

  assign event_pick        = pick(port_event_valid, event_turn[0]);
  assign event_valid       = |port_event_valid;
  assign event_data        = event_pick[1] ? port_event_data[1] : port_event_data[0];
  assign port_event_ready  = event_pick & {PORTS{event_ready}};

  logic [PORTS-1:0] free_pick;

  assign free_pick       = pick(port_free_valid, free_turn[0]);
  assign free_valid      = |port_free_valid;
  assign free_kind       = free_pick[1] ? port_free_kind[1] : port_free_kind[0];
  assign free_ptr        = free_pick[1] ? port_free_ptr[1] : port_free_ptr[0];
  assign port_free_ready = free_pick & {PORTS{free_ready}};

endmodule
