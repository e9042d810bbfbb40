module cro_emit_side
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               push_valid,
    input  logic  [SIDE_W-1:0] push_queue,
    input  beat_t              push_beat,
    input  logic               push_ctx_valid,
    output logic               push_ready,

    input logic                      bind_valid,
    input logic         [SIDE_W-1:0] bind_queue,
    input flow_id_t                  bind_flow_id,
    input logic                      bind_dir,
    input logic                      bind_present,
    input cache_index_t              bind_index,

    input  flow_id_t              ahead_flow_id,
    input  logic                  ahead_dir,
    output logic                  head_match,
    output logic     [SIDE_W-1:0] match_queue,
    output logic                  any_free,
    output logic     [SIDE_W-1:0] free_queue,
    output logic                  ahead_match,

    input  logic         [CACHE_ENTRIES-1:0] entry_ready,
    input  logic                             refused,
    input  logic                             refused_present,
    input  cache_index_t                     refused_index,
    input  logic                             pass,
    output logic                             pick_valid,
    output logic         [       SIDE_W-1:0] pick,

    input logic [SIDE_QUEUES-1:0] hold,

    output logic     [SIDE_QUEUES-1:0] bound,
    output flow_id_t [SIDE_QUEUES-1:0] bound_flow_id,
    output logic     [SIDE_QUEUES-1:0] bound_dir,
    output logic     [SIDE_QUEUES-1:0] more,

    output logic  [SIDE_QUEUES-1:0] out_valid,
    input  logic  [SIDE_QUEUES-1:0] out_ready,
    output beat_t [SIDE_QUEUES-1:0] out_beat,
    output logic  [SIDE_QUEUES-1:0] out_ctx_valid
);

  localparam int ENTRY_W = STORED_W + 1;
  localparam int SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int SIDE_PTR_W = $clog2(SIDE_DEPTH);
  localparam int STAGE = 2;

  typedef logic [SIDE_PTR_W-1:0] side_ptr_t;

  // The queues share one ram, each in its own region, with two staged entries per queue in front
  // of it. The ram gives one read a cycle, first to the queue being read out, so a burst from a
  // side queue still takes a beat every cycle.
  logic [SIDE_QUEUES-1:0] in_ready;
  logic [SIDE_QUEUES-1:0] push;
  logic [SIDE_QUEUES-1:0] pop;
  logic [SIDE_QUEUES-1:0][SIDE_COUNT_W-1:0] count;
  logic [SIDE_QUEUES-1:0][SIDE_COUNT_W-1:0] ram_count;
  side_ptr_t [SIDE_QUEUES-1:0] wr_ptr;
  side_ptr_t [SIDE_QUEUES-1:0] rd_ptr;
  logic [SIDE_QUEUES-1:0][1:0] stage_count;
  logic [SIDE_QUEUES-1:0] stage_head;
  logic [SIDE_QUEUES-1:0] stage_tail;
  logic [ENTRY_W-1:0] stage_data[SIDE_QUEUES][STAGE];
  logic [SIDE_QUEUES-1:0] needs;
  logic read_valid;
  logic [SIDE_W-1:0] read_queue;
  logic read_pending;
  logic [SIDE_W-1:0] pending_queue;
  logic [ENTRY_W-1:0] ram_rdata;

  assign push_ready = in_ready[push_queue];

  always_comb begin
    for (int q = 0; q < SIDE_QUEUES; q++) begin
      in_ready[q] = rst_n && (count[q] != SIDE_COUNT_W'(unsigned'(SIDE_DEPTH)));
      push[q] = push_valid && (push_queue == SIDE_W'(unsigned'(q))) && in_ready[q];
      pop[q] = out_valid[q] && out_ready[q];
      needs[q] = (ram_count[q] != '0) && ((stage_count[q]
          + 2'(read_pending && (pending_queue == SIDE_W'(unsigned'(q)))) - 2'(pop[q]))
          < 2'(unsigned'(STAGE)));
    end
    read_valid = 1'b0;
    read_queue = '0;
    for (int q = SIDE_QUEUES - 1; q >= 0; q--) begin
      if (needs[q]) begin
        read_valid = 1'b1;
        read_queue = SIDE_W'(unsigned'(q));
      end
    end
    for (int q = SIDE_QUEUES - 1; q >= 0; q--) begin
      if (needs[q] && out_ready[q]) begin
        read_queue = SIDE_W'(unsigned'(q));
      end
    end
  end

  cro_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(SIDE_QUEUES * SIDE_DEPTH)
  ) u_store (
      .clk  (clk),
      .we   (push != '0),
      .waddr({push_queue, wr_ptr[push_queue]}),
      .wdata({push_beat.data, push_beat.last, push_beat.meta, push_ctx_valid}),
      .re   (read_valid),
      .raddr({read_queue, rd_ptr[read_queue]}),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      for (int q = 0; q < SIDE_QUEUES; q++) begin
        count[q]       <= '0;
        ram_count[q]   <= '0;
        wr_ptr[q]      <= '0;
        rd_ptr[q]      <= '0;
        stage_count[q] <= '0;
        stage_head[q]  <= 1'b0;
        stage_tail[q]  <= 1'b0;
      end
    end else begin
      read_pending <= read_valid;
      for (int q = 0; q < SIDE_QUEUES; q++) begin
        count[q] <= count[q] + SIDE_COUNT_W'(push[q]) - SIDE_COUNT_W'(pop[q]);
        ram_count[q] <= ram_count[q] + SIDE_COUNT_W'(push[q])
            - SIDE_COUNT_W'(read_valid && (read_queue == SIDE_W'(unsigned'(q))));
        stage_count[q] <= stage_count[q]
            + 2'(read_pending && (pending_queue == SIDE_W'(unsigned'(q)))) - 2'(pop[q]);
        if (push[q]) begin
          wr_ptr[q] <= wr_ptr[q] + side_ptr_t'(1);
        end
        if (read_valid && (read_queue == SIDE_W'(unsigned'(q)))) begin
          rd_ptr[q] <= rd_ptr[q] + side_ptr_t'(1);
        end
        if (read_pending && (pending_queue == SIDE_W'(unsigned'(q)))) begin
          stage_tail[q] <= !stage_tail[q];
        end
        if (pop[q]) begin
          stage_head[q] <= !stage_head[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pending_queue <= read_queue;
    if (read_pending) begin
      stage_data[pending_queue][stage_tail[pending_queue]] <= ram_rdata;
    end
  end

  for (genvar s = 0; s < SIDE_QUEUES; s++) begin : g_queue
    assign out_valid[s] = stage_count[s] != '0;
    stored_t out_stored;

    assign {out_stored, out_ctx_valid[s]} = stage_data[s][stage_head[s]];
    assign out_beat[s] = beat_of(out_stored);

    // a beat beyond the head, so a burst may go on past the head packet
    assign more[s] = count[s] > SIDE_COUNT_W'(unsigned'(1));

    // binding lasts while the queue holds beats or a user still refers to it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bound[s] <= 1'b0;
      end else if (bind_valid && (bind_queue == SIDE_W'(unsigned'(s)))) begin
        bound[s] <= 1'b1;
      end else if ((count[s] == '0) && !push[s] && !hold[s]) begin
        bound[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (bind_valid && (bind_queue == SIDE_W'(unsigned'(s)))) begin
        bound_flow_id[s] <= bind_flow_id;
        bound_dir[s]     <= bind_dir;
      end
    end
  end

  // queues bound to the head's direction and to the direction behind it, and a free queue
  always_comb begin
    head_match  = 1'b0;
    ahead_match = 1'b0;
    any_free    = 1'b0;
    match_queue = '0;
    free_queue  = '0;
    for (int s = SIDE_QUEUES - 1; s >= 0; s--) begin
      if (bound[s] && (bound_flow_id[s] == bind_flow_id) && (bound_dir[s] == bind_dir)) begin
        head_match  = 1'b1;
        match_queue = SIDE_W'(unsigned'(s));
      end
      if (bound[s] && (bound_flow_id[s] == ahead_flow_id) && (bound_dir[s] == ahead_dir)) begin
        ahead_match = 1'b1;
      end
      if (!bound[s]) begin
        any_free   = 1'b1;
        free_queue = SIDE_W'(unsigned'(s));
      end
    end
  end

  // entry each queue waits for, learned from the head lookup or a refused claim
  logic [SIDE_QUEUES-1:0] known;
  cache_index_t [SIDE_QUEUES-1:0] index;
  logic [SIDE_QUEUES-1:0] can;
  logic [SIDE_W-1:0] pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else if (bind_valid) begin
      known[bind_queue] <= bind_present;
    end else if (refused) begin
      known[pick] <= refused_present;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_valid) begin
      index[bind_queue] <= bind_index;
    end else if (refused) begin
      index[pick] <= refused_index;
    end
  end

  // candidates for a claim, round robin
  always_comb begin
    for (int s = 0; s < SIDE_QUEUES; s++) begin
      can[s] = bound[s] && out_valid[s] && (!known[s] || entry_ready[index[s]]);
    end
    pick_valid = 1'b0;
    pick       = pointer;
    for (int k = SIDE_QUEUES - 1; k >= 0; k--) begin
      if (can[pointer+SIDE_W'(unsigned'(k))]) begin
        pick_valid = 1'b1;
        pick       = pointer + SIDE_W'(unsigned'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (pass && pick_valid) begin
      pointer <= pick + SIDE_W'(unsigned'(1));
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // a queued beat's keep follows from its length
  logic unused;
  assign unused = ^push_beat.keep;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
