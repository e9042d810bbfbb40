module cro_seg_ready
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter  int READY_DEPTH = 64,
    parameter  int OUT_DEPTH   = 4,
    parameter  int END_DEPTH   = 16,
    localparam int END_COUNT_W = $clog2(END_DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    // pushes from the array pipe
    input  logic             push_valid,
    input  logic             push_lane,
    input  seg_ptr_t         push_array,
    input  logic [4:0]       owed,
    output logic             room,
    // pops through the array pipe, which read the drain from the array
    output logic             pop_valid,
    input  logic             pop_ready,
    output seg_req_t         pop_req,
    input  logic             pop_done,
    input  logic             pop_done_lane,
    input  logic             link_done,
    input  logic             link_done_lane,
    input  seg_ptr_t         link_done_next,
    input  logic             drain_valid,
    input  logic             drain_lane,
    input  drain_t           drain,
    // stream ends without a leaf, which go to the slots ahead of the ready list
    input  logic             end_valid,
    input  logic             end_lane,
    input  drain_t           end_drain,
    output logic [END_COUNT_W-1:0] end_free,
    // extensions reach the slot, or the drain while it still waits here
    input  logic             extend_valid,
    input  logic             extend_lane,
    input  flow_id_t         extend_flow_id,
    input  logic             extend_dir,
    input  seq_t             extend_stop,
    input  logic             extend_end_of_stream,
    input  logic             extend_abort,
    output logic [LANES-1:0] lane_extend_valid,
    output flow_id_t [LANES-1:0] lane_extend_flow_id,
    output logic [LANES-1:0] lane_extend_dir,
    output seq_t [LANES-1:0] lane_extend_stop,
    output logic [LANES-1:0] lane_extend_end_of_stream,
    output logic [LANES-1:0] lane_extend_abort,
    // lanes
    output logic [LANES-1:0] lane_pop_valid,
    input  logic [LANES-1:0] lane_pop_ready,
    output drain_t [LANES-1:0] lane_pop
);

  localparam int READY_COUNT_W = $clog2(READY_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_INDEX_W = $clog2(OUT_DEPTH);

  // the first free entry after this cycle's pop
  function automatic logic [OUT_INDEX_W-1:0] out_slot(logic [OUT_DEPTH-1:0] used, logic popped);
    logic [OUT_INDEX_W-1:0] slot;
    slot = '0;
    for (int e = OUT_DEPTH - 1; e >= 0; e--) begin
      if (!used[e]) begin
        slot = OUT_INDEX_W'(unsigned'(e));
      end
    end
    if (used == '1) begin
      slot = OUT_INDEX_W'(unsigned'(OUT_DEPTH - 1));
    end else if (popped && slot != '0) begin
      slot = slot - 1'b1;
    end
    return slot;
  endfunction

  logic     [LANES-1:0]                    list_valid;
  logic     [LANES-1:0]                    list_pop;
  seg_ptr_t [LANES-1:0]                    list_head;
  logic     [LANES-1:0][READY_COUNT_W-1:0] list_count;
  logic     [LANES-1:0][  OUT_COUNT_W-1:0] out_count;
  logic     [LANES-1:0][  OUT_COUNT_W-1:0] asked;
  logic     [LANES-1:0]                    wants;
  logic     [LANES-1:0]                    list_room;
  drain_t   [LANES-1:0][    OUT_DEPTH-1:0] out_drain;
  logic     [LANES-1:0][    OUT_DEPTH-1:0] out_used;
  logic     [LANES-1:0][    OUT_DEPTH-1:0] out_match;
  logic     [LANES-1:0]                    out_pop;
  logic     [LANES-1:0]                    pending_valid;
  logic     [LANES-1:0]                    pending_popped;
  flow_id_t [LANES-1:0]                    pending_flow_id;
  logic     [LANES-1:0]                    pending_dir;
  seq_t     [LANES-1:0]                    pending_stop;
  logic     [LANES-1:0]                    pending_end_of_stream;
  logic     [LANES-1:0]                    pending_abort;
  logic     [LANES-1:0]                    out_push;
  logic                                    chosen;
  logic                                    turn;
  logic     [LANES-1:0]                    enter_room;
  logic     [LANES-1:0]                    spill_list_valid;
  seg_ptr_t [LANES-1:0]                    spill_list_array;
  logic     [LANES-1:0]                    spill_valid;
  logic     [LANES-1:0]                    spill_ready;
  seg_req_t [LANES-1:0]                    spill_req;
  logic                                    spill_any;
  logic                                    spill_lane;
  logic     [LANES-1:0]                    end_waiting;
  logic     [LANES-1:0]                    end_move;
  drain_t   [LANES-1:0]                    end_head;
  logic     [LANES-1:0][  END_COUNT_W-1:0] end_count;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [LANES-1:0]                    list_in_ready;
  logic     [LANES-1:0]                    end_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // arrays past the on-chip list are threaded through their headers in dram
    cro_seg_spill #(
        .LANE(l)
    ) u_spill (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid && push_lane == 1'(unsigned'(l))),
        .push_array(push_array),
        .owed      (owed),
        .room      (enter_room[l]),
        .list_valid(spill_list_valid[l]),
        .list_array(spill_list_array[l]),
        .list_room (list_room[l]),
        .req_valid (spill_valid[l]),
        .req_ready (spill_ready[l]),
        .req       (spill_req[l]),
        .done_valid(link_done && link_done_lane == 1'(unsigned'(l))),
        .done_next (link_done_next)
    );

    // the on-chip ready list of the lane
    cro_fifo #(
        .WIDTH(SEG_PTR_W),
        .DEPTH(READY_DEPTH)
    ) u_list (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (spill_list_valid[l]),
        .in_ready (list_in_ready[l]),
        .in_data  (spill_list_array[l]),
        .out_valid(list_valid[l]),
        .out_ready(list_pop[l]),
        .out_data (list_head[l]),
        .count    (list_count[l])
    );

    // stream ends wait here until no pop of the lane is in flight and the queue has room
    cro_fifo #(
        .WIDTH($bits(drain_t)),
        .DEPTH(END_DEPTH)
    ) u_ends (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (end_valid && end_lane == 1'(unsigned'(l))),
        .in_ready (end_in_ready[l]),
        .in_data  (end_drain),
        .out_valid(end_waiting[l]),
        .out_ready(end_move[l]),
        .out_data (end_head[l]),
        .count    (end_count[l])
    );

    assign end_move[l] = end_waiting[l] && asked[l] == '0 &&
        out_count[l] < OUT_COUNT_W'(unsigned'(OUT_DEPTH));

    // drains read from their array wait for a slot in a shift queue, where extensions reach them
    assign out_push[l] = (drain_valid && drain_lane == 1'(unsigned'(l))) || end_move[l];
    assign out_pop[l] = lane_pop_valid[l] && lane_pop_ready[l];
    assign lane_pop_valid[l] = out_used[l][0];
    assign lane_pop[l] = out_drain[l][0];

    // entries behind the offered one take extensions in place
    logic fresh;
    logic fresh_head;
    logic fresh_pending;
    logic fresh_direct;
    logic pending_send;

    assign fresh = extend_valid && extend_lane == 1'(unsigned'(l));

    for (genvar e = 0; e < OUT_DEPTH; e++) begin : g_entry
      assign out_match[l][e] = fresh && e != 0 && out_used[l][e] &&
          out_drain[l][e].flow_id == extend_flow_id && out_drain[l][e].dir == extend_dir;
    end

    // The offered drain must not change, so its extension waits in a pending register and
    // is sent once the slot has popped the drain and the lane's extension port is free.
    assign fresh_head = fresh && out_used[l][0] && !out_pop[l] &&
        out_drain[l][0].flow_id == extend_flow_id && out_drain[l][0].dir == extend_dir;
    assign fresh_pending = fresh && pending_valid[l] && pending_flow_id[l] == extend_flow_id &&
        pending_dir[l] == extend_dir;
    assign fresh_direct = fresh && !fresh_head && !fresh_pending && !(|out_match[l]);
    assign pending_send = pending_valid[l] && pending_popped[l] && !fresh_direct &&
        !fresh_pending;

    assign lane_extend_valid[l]         = fresh_direct || pending_send;
    assign lane_extend_flow_id[l]       = fresh_direct ? extend_flow_id : pending_flow_id[l];
    assign lane_extend_dir[l]           = fresh_direct ? extend_dir : pending_dir[l];
    assign lane_extend_stop[l]          = fresh_direct ? extend_stop : pending_stop[l];
    assign lane_extend_end_of_stream[l] = fresh_direct ? extend_end_of_stream :
        pending_end_of_stream[l];
    assign lane_extend_abort[l]         = fresh_direct ? extend_abort : pending_abort[l];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_valid[l] <= 1'b0;
      end else if (fresh_head || fresh_pending) begin
        pending_valid[l]  <= 1'b1;
        pending_popped[l] <= fresh_pending ? (pending_popped[l] || out_pop[l]) : 1'b0;
      end else if (pending_send) begin
        pending_valid[l] <= 1'b0;
      end else if (out_pop[l] && pending_valid[l]) begin
        pending_popped[l] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (fresh_head || fresh_pending) begin
        pending_flow_id[l]       <= extend_flow_id;
        pending_dir[l]           <= extend_dir;
        pending_stop[l]          <= extend_stop;
        pending_end_of_stream[l] <= extend_end_of_stream;
        pending_abort[l]         <= extend_abort;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_used[l] <= '0;
      end else begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (out_pop[l]) begin
            out_used[l][e] <= (e + 1 < OUT_DEPTH) ? out_used[l][(e+1)%OUT_DEPTH] : 1'b0;
          end
        end
        if (out_push[l]) begin
          out_used[l][out_slot(out_used[l], out_pop[l])] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < OUT_DEPTH; e++) begin
        if (out_pop[l] && e + 1 < OUT_DEPTH) begin
          out_drain[l][e] <= out_drain[l][(e+1)%OUT_DEPTH];
        end
        if (out_match[l][e] && !out_pop[l]) begin
          out_drain[l][e].stop          <= extend_stop;
          out_drain[l][e].end_of_stream <= extend_end_of_stream;
          out_drain[l][e].abort         <= extend_abort;
        end else if (out_match[l][e]) begin
          out_drain[l][(e+OUT_DEPTH-1)%OUT_DEPTH].stop          <= extend_stop;
          out_drain[l][(e+OUT_DEPTH-1)%OUT_DEPTH].end_of_stream <= extend_end_of_stream;
          out_drain[l][(e+OUT_DEPTH-1)%OUT_DEPTH].abort         <= extend_abort;
        end
      end
      if (out_push[l]) begin
        out_drain[l][out_slot(out_used[l], out_pop[l])] <= end_move[l] ? end_head[l] : drain;
      end
    end

    always_comb begin
      out_count[l] = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        out_count[l] = out_count[l] + OUT_COUNT_W'(out_used[l][e]);
      end
    end

    // pops in flight never exceed the room of the output queue
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        asked[l] <= '0;
      end else begin
        asked[l] <= asked[l] + OUT_COUNT_W'(list_pop[l]) -
            OUT_COUNT_W'(pop_done && pop_done_lane == 1'(unsigned'(l)));
      end
    end

    assign wants[l] = list_valid[l] && !end_waiting[l] &&
        (OUT_COUNT_W + 1)'(asked[l]) + (OUT_COUNT_W + 1)'(out_count[l]) <
        (OUT_COUNT_W + 1)'(unsigned'(OUT_DEPTH));
    assign list_pop[l] = pop_valid && pop_ready && !spill_any && chosen == 1'(unsigned'(l));
    assign list_room[l] = list_count[l] < READY_COUNT_W'(unsigned'(READY_DEPTH));
    assign spill_ready[l] = pop_ready && spill_any && spill_lane == 1'(unsigned'(l));
  end

  // links go first, then the lanes take turns
  assign spill_any = |spill_valid;
  assign spill_lane = !spill_valid[0];
  assign chosen = (wants[1] && (turn || !wants[0])) ? 1'b1 : 1'b0;
  assign pop_valid = |wants || spill_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= 1'b0;
    end else if (pop_valid && pop_ready && !spill_any) begin
      turn <= !chosen;
    end
  end

  always_comb begin
    pop_req       = '0;
    pop_req.kind  = REQ_POP;
    pop_req.array = list_head[chosen];
    pop_req.lane  = chosen;
    if (spill_any) begin
      pop_req = spill_req[spill_lane];
    end
  end

  assign room = &enter_room;

  always_comb begin
    end_free = END_COUNT_W'(unsigned'(END_DEPTH));
    for (int l = 0; l < LANES; l++) begin
      if (END_COUNT_W'(unsigned'(END_DEPTH)) - end_count[l] < end_free) begin
        end_free = END_COUNT_W'(unsigned'(END_DEPTH)) - end_count[l];
      end
    end
  end

endmodule
