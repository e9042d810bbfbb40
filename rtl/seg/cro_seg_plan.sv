module cro_seg_plan
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // plan builder
    input  logic                    alloc_valid,
    output logic                    alloc_ready,
    output plan_t                   alloc_plan,
    output plan_seq_t               alloc_seq,
    output item_index_t             alloc_first,
    input  logic                    item_valid,
    input  plan_item_t              item,
    input  logic                    head_valid,
    input  plan_t                   head_plan,
    input  plan_head_t              head,
    input  logic                    committed_valid,
    input  plan_t                   committed_plan,
    input  logic                    root_free_valid,
    output logic                    root_free_ready,
    input  plan_seq_t               root_free_plan,
    input  node_ptr_t               root_free_node,
    // publications of the array pipe, read back when the plan is reported
    input  logic                    publish_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_seq_t               publish_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  publish_t                publish,
    input  plan_t                   publish_read_plan,
    output publish_t                publish_read,
    // roots whose plan is done
    output logic                    free_valid,
    input  logic                    free_ready,
    output node_ptr_t               free_node,
    // reports into the array pipe
    output logic                    report_valid,
    input  logic                    report_ready,
    output seg_req_t                report_req,
    // store engine
    input  logic                    plan_read_valid,
    input  plan_t                   plan_read_plan,
    output plan_head_t              plan_read_head,
    input  logic                    item_read_valid,
    input  item_index_t             item_read_index,
    output plan_item_t              item_read_data,
    input  logic                    issued_valid,
    output logic                    issued_ready,
    input  plan_t                   issued_plan,
    output logic       [PLANS-1:0]  plan_issued,
    output plan_seq_t               plan_oldest,
    // datagram plans of each port, whose bytes its store engine reads from their chains
    output logic      [PORTS-1:0]   gram_valid,
    input  logic      [PORTS-1:0]   gram_ready,
    output gram_job_t [PORTS-1:0]   gram_job,
    output logic [GRAM_COUNT_W-1:0] gram_count
);

  localparam int REPORT_DEPTH = 16;
  localparam int ROOT_DEPTH = 16;

  typedef logic [ITEM_INDEX_W:0] item_count_t;

  plan_seq_t                   next_plan;
  item_count_t                 next_item;
  item_count_t                 oldest_item;
  item_count_t [PLANS-1:0]     item_end;
  seg_ptr_t    [PLANS-1:0]     plan_array;
  publish_t    [PLANS-1:0]     plan_publish;
  plan_t                       oldest_index;
  logic        [PLANS-1:0]     committed;
  logic                        report_head_valid;
  logic                        reclaim;
  plan_seq_t                   in_use;
  item_count_t                 items_in_use;

  assign oldest_index = plan_oldest[PLAN_W-1:0];
  assign in_use       = next_plan - plan_oldest;
  assign items_in_use = next_item - oldest_item;

  // allocation in ring order, with room for the largest plan
  assign alloc_ready = rst_n && !in_use[PLAN_SEQ_W-1] &&
      items_in_use <= item_count_t'(ITEMS - PLAN_ITEMS_MAX);
  assign alloc_plan  = next_plan[PLAN_W-1:0];
  assign alloc_seq   = next_plan;
  assign alloc_first = next_item[ITEM_INDEX_W-1:0];

  // reclaim the oldest plans once reported
  assign reclaim = plan_oldest != next_plan && plan_issued[oldest_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_plan   <= '0;
      next_item   <= '0;
      plan_oldest <= '0;
      oldest_item <= '0;
      plan_issued <= '1;
    end else begin
      if (alloc_valid && alloc_ready) begin
        next_plan <= next_plan + 1'b1;
      end
      if (item_valid) begin
        next_item <= next_item + 1'b1;
      end
      if (reclaim) begin
        plan_oldest <= plan_oldest + 1'b1;
        oldest_item <= item_end[oldest_index];
      end
      if (issued_valid && issued_ready) begin
        plan_issued[issued_plan] <= 1'b1;
      end
      if (alloc_valid && alloc_ready) begin
        plan_issued[alloc_plan] <= 1'b0;
      end
    end
  end

  // a report waits until its plan's store has been committed to the array
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        committed[alloc_plan] <= 1'b0;
      end
      if (committed_valid) begin
        committed[committed_plan] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      item_end[head_plan]   <= next_item;
      plan_array[head_plan] <= head.array;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PLANS; p++) begin
        plan_publish[p].valid <= 1'b0;
      end
    end else begin
      if (alloc_valid && alloc_ready) begin
        plan_publish[alloc_plan].valid <= 1'b0;
      end
      if (publish_valid) begin
        plan_publish[publish_plan[PLAN_W-1:0]] <= publish;
      end
    end
  end

  assign publish_read = (publish_valid && publish_plan[PLAN_W-1:0] == publish_read_plan) ?
      publish : plan_publish[publish_read_plan];

  // plan heads and items, read by the store engine
  cro_ram_1r1w #(
      .WIDTH(PLAN_HEAD_W),
      .DEPTH(PLANS)
  ) u_heads (
      .clk  (clk),
      .we   (head_valid),
      .waddr(head_plan),
      .wdata(head),
      .re   (plan_read_valid),
      .raddr(plan_read_plan),
      .rdata(plan_read_head)
  );

  cro_ram_1r1w #(
      .WIDTH(PLAN_ITEM_W),
      .DEPTH(ITEMS)
  ) u_items (
      .clk  (clk),
      .we   (item_valid),
      .waddr(next_item[ITEM_INDEX_W-1:0]),
      .wdata(item),
      .re   (item_read_valid),
      .raddr(item_read_index),
      .rdata(item_read_data)
  );

  // reports become array-pipe requests
  seg_req_t report_in;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REPORT_DEPTH+1)-1:0] report_count;
  logic [$clog2(ROOT_DEPTH+1)-1:0] root_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // the distance is taken in ring indices, so a report past the index wrap keeps its ring position
  plan_t report_distance;

  assign report_distance = issued_plan - oldest_index;

  always_comb begin
    report_in       = '0;
    report_in.kind  = REQ_REPORT;
    report_in.array = plan_array[issued_plan];
    report_in.plan  = plan_oldest + plan_seq_t'(report_distance);
  end

  cro_fifo #(
      .WIDTH($bits(seg_req_t)),
      .DEPTH(REPORT_DEPTH)
  ) u_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issued_valid),
      .in_ready (issued_ready),
      .in_data  (report_in),
      .out_valid(report_head_valid),
      .out_ready(report_ready && report_valid),
      .out_data (report_req),
      .count    (report_count)
  );

  assign report_valid = report_head_valid && committed[report_req.plan[PLAN_W-1:0]];

  // roots of merged segments, freed once the merging plan is done
  logic      root_valid;
  plan_seq_t root_plan;

  cro_fifo #(
      .WIDTH(PLAN_SEQ_W + NODE_PTR_W),
      .DEPTH(ROOT_DEPTH)
  ) u_roots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (root_free_valid),
      .in_ready (root_free_ready),
      .in_data  ({root_free_plan, root_free_node}),
      .out_valid(root_valid),
      .out_ready(free_valid && free_ready),
      .out_data ({root_plan, free_node}),
      .count    (root_count)
  );

  assign free_valid = root_valid && plan_done(root_plan, plan_oldest, plan_issued);

  // datagram plans, in creation order within each port
  gram_job_t gram_in;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] gram_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  logic [PORTS-1:0][GRAM_COUNT_W-1:0] gram_port_count;

  always_comb begin
    gram_in              = '0;
    gram_in.plan         = head_plan;
    gram_in.port         = head.port;
    gram_in.chain        = head.chain;
    gram_in.chain_blocks = head.chain_blocks;
    gram_in.length       = head.length;
    gram_in.after_valid  = head.after_valid;
    gram_in.after        = head.after;
  end

  // One queue per port, so a datagram never waits behind one of the other port. Admission bounds
  // the sum of both, so neither overflows.
  for (genvar p = 0; p < PORTS; p++) begin : g_gram
    cro_fifo #(
        .WIDTH($bits(gram_job_t)),
        .DEPTH(GRAM_JOBS)
    ) u_grams (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (head_valid && head.datagram && head.port == 1'(unsigned'(p))),
        .in_ready (gram_in_ready[p]),
        .in_data  (gram_in),
        .out_valid(gram_valid[p]),
        .out_ready(gram_ready[p]),
        .out_data (gram_job[p]),
        .count    (gram_port_count[p])
    );
  end

  assign gram_count = gram_port_count[0] + gram_port_count[1];

endmodule
