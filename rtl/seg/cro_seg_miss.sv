module cro_seg_miss
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter  int LINES  = 32,
    parameter  int FETCHES  = 8,
    localparam int LINE_W = $clog2(LINES),
    localparam int FETCH_W = (FETCHES > 1) ? $clog2(FETCHES) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  mem_addr_t                base,
    // parked requests
    input  logic                     park_valid,
    input  seg_req_t                 park_req,
    output logic                     room,
    output logic       [5:0]         held,
    input  logic                     commit_new,
    // cache state
    input  seg_ptr_t   [LINES-1:0]   line_array,
    input  logic       [LINES-1:0]   line_valid,
    output logic       [LINES-1:0]   line_busy,
    input  logic       [LINES-1:0]   pipe_lines,
    // requests into the array pipe
    output logic                     evict_valid,
    output seg_ptr_t                 evict_array,
    input  logic                     evict_ready,
    input  logic                     evicted_valid,
    input  seg_ptr_t                 evicted_array,
    input  logic                     evicted_dirty,
    input  logic                     evicted_direct,
    input  seg_array_t               evicted_image,
    output logic                     writeback_free,
    input  logic                     writeback_claim,
    output logic                     fill_valid,
    output seg_ptr_t                 fill_array,
    input  seg_ptr_t                 fill_select,
    output seg_array_t               fill_image,
    input  logic                     fill_ready,
    input  logic                     fill_done,
    output logic                     retry_valid,
    output seg_req_t                 retry_req,
    input  logic                     retry_ready,
    // dram
    cro_mem_rd_if.client             mem_rd,
    cro_mem_wr_if.client             mem_wr
);

  localparam int PARK_DEPTH = 16;

  typedef enum logic [3:0] {
    M_IDLE,
    M_QUEUE,
    M_START,
    M_EVICT,
    M_EVICT_WAIT,
    M_WRITE,
    M_READ,
    M_READ_WAIT,
    M_FILL,
    M_FILL_WAIT,
    M_RETRY
  } m_state_e;

  typedef logic [ARRAY_BEATS-1:0][DATA_W-1:0] beats_t;

  // parked requests take slots in order; slots of one line work in the order they were taken
  logic                            head_valid;
  seg_req_t                        head;
  logic [$clog2(PARK_DEPTH+1)-1:0] park_count;
  logic                            assign_slot;
  logic [FETCH_W-1:0]               free_slot;
  logic                            free_any;
  logic [FETCHES-1:0]              head_ahead;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            park_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH($bits(seg_req_t)),
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (park_valid),
      .in_ready (park_in_ready),
      .in_data  (park_req),
      .out_valid(head_valid),
      .out_ready(assign_slot),
      .out_data (head),
      .count    (park_count)
  );

  // stage 1 and the second passes can still park after a request is admitted
  assign room = park_count <= ($clog2(PARK_DEPTH+1))'(unsigned'(PARK_DEPTH - 8));

  // slots
  m_state_e   [FETCHES-1:0]              state;
  seg_req_t   [FETCHES-1:0]              request;
  seg_ptr_t   [FETCHES-1:0]              victim;
  logic       [FETCHES-1:0][FETCHES-1:0] ahead;
  logic       [FETCHES-1:0][1:0]         beat;
  beats_t     [FETCHES-1:0]              beats;
  logic       [FETCHES-1:0][LINE_W-1:0]  slot_line;
  logic       [FETCHES-1:0]              install;
  logic       [FETCHES-1:0]              hit;

  // one eviction at a time holds the write-back buffer until its slot has written it
  logic                                evict_lock;
  logic                                writer_busy;
  logic       [FETCH_W-1:0]             writer;
  beats_t                              image_beats;
  logic       [1:0]                    write_beat;
  logic       [FETCHES-1:0]              idle;
  logic       [FETCHES-1:0]              queued;
  logic       [FETCHES-1:0]              active_line;
  logic       [FETCHES-1:0]              present;
  logic       [FETCHES-1:0]              hit_queued;
  logic       [FETCHES-1:0]              hit_waits;
  logic       [FETCHES-1:0]              leave;

  // a dirty line replaced by a new array in the pipe, written back from the buffer without a slot
  logic                                direct_held;
  logic                                direct_write;
  seg_ptr_t                            direct_array;
  seg_ptr_t                            write_array;

  // one slot a cycle on each shared port, the lowest first
  logic       [FETCHES-1:0]              want_evict;
  logic       [FETCHES-1:0]              want_write;
  logic       [FETCHES-1:0]              want_read;
  logic       [FETCHES-1:0]              want_fill;
  logic       [FETCHES-1:0]              want_retry;
  logic       [FETCHES-1:0]              want_first;
  logic       [FETCH_W-1:0]             pick_evict;
  logic       [FETCH_W-1:0]             pick_write;
  logic       [FETCH_W-1:0]             pick_read;
  logic       [FETCH_W-1:0]             pick_fill;
  logic       [FETCH_W-1:0]             pick_retry;

  function automatic logic [FETCH_W-1:0] lowest(logic [FETCHES-1:0] want);
    logic [FETCH_W-1:0] index;
    index = '0;
    for (int s = FETCHES - 1; s >= 0; s--) begin
      if (want[s]) begin
        index = FETCH_W'(unsigned'(s));
      end
    end
    return index;
  endfunction

  always_comb begin
    line_busy  = '0;
    head_ahead = '0;
    evict_lock = direct_held;
    for (int s = 0; s < FETCHES; s++) begin
      idle[s]   = state[s] == M_IDLE;
      queued[s] = state[s] == M_QUEUE;
      // a queued slot judges its line only later, so it keeps no install out
      if (!idle[s] && !queued[s]) begin
        line_busy[slot_line[s]] = 1'b1;
      end
      if (!idle[s] && slot_line[s] == head.array[LINE_W-1:0]) begin
        head_ahead[s] = 1'b1;
      end
      if (state[s] == M_EVICT_WAIT || state[s] == M_WRITE) begin
        evict_lock = 1'b1;
      end
    end
    for (int s = 0; s < FETCHES; s++) begin
      want_evict[s] = state[s] == M_EVICT && !evict_lock;
      want_write[s] = state[s] == M_WRITE;
      want_read[s]  = state[s] == M_READ;
      want_fill[s]  = state[s] == M_FILL;
      want_retry[s] = state[s] == M_RETRY;
      want_first[s] = want_retry[s] && request[s].kind != REQ_OP;
    end
    free_any   = |idle;
    free_slot  = lowest(idle);
    pick_evict = lowest(want_evict);
    pick_write = lowest(want_write);
    pick_read  = lowest(want_read);
    pick_fill  = lowest(want_fill);
    // retries other than operations first, since the pipe takes them ahead of second passes
    pick_retry = want_first != '0 ? lowest(want_first) : lowest(want_retry);
  end

  assign assign_slot = head_valid && free_any;

  // A queued slot leaves once the slots ahead of it are done, or early when its array is in the
  // line and no slot works on the line, so two arrays of one line do not evict each other for
  // every request. One slot of a line leaves at a time, the oldest hit first.
  always_comb begin
    for (int s = 0; s < FETCHES; s++) begin
      active_line[s] = 1'b0;
      for (int t = 0; t < FETCHES; t++) begin
        if (!idle[t] && !queued[t] && slot_line[t] == slot_line[s]) begin
          active_line[s] = 1'b1;
        end
      end
      hit_queued[s] = queued[s] && line_valid[slot_line[s]] &&
          line_array[slot_line[s]] == request[s].array;
      present[s] = queued[s] && !active_line[s] && ((ahead[s] & ~idle) == '0 || hit_queued[s]);
    end
    for (int s = 0; s < FETCHES; s++) begin
      hit_waits[s] = 1'b0;
      for (int t = 0; t < FETCHES; t++) begin
        if (present[t] && hit_queued[t] && slot_line[t] == slot_line[s]) begin
          hit_waits[s] = 1'b1;
        end
      end
      leave[s] = present[s] && (hit_queued[s] ? (ahead[s] & present & hit_queued) == '0 :
                                (ahead[s] & present) == '0 && !hit_waits[s]);
    end
  end

  // the pipe may replace a dirty line only while no eviction holds or is about to take the buffer
  assign writeback_free = !evict_lock && !(|want_evict);

  // requests parked or in a slot, any of which may still go to the plan builder
  always_comb begin
    held = 6'(park_count);
    for (int s = 0; s < FETCHES; s++) begin
      held = held + 6'(!idle[s]);
    end
  end

  for (genvar s = 0; s < FETCHES; s++) begin : g_slot
    assign slot_line[s] = request[s].array[LINE_W-1:0];
    assign hit[s] = line_valid[slot_line[s]] && line_array[slot_line[s]] == request[s].array;
    assign install[s] = request[s].kind == REQ_COMMIT && commit_new;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[s] <= M_IDLE;
      end else begin
        case (state[s])
          M_IDLE: begin
            if (assign_slot && free_slot == FETCH_W'(unsigned'(s))) begin
              state[s] <= head_ahead != '0 ? M_QUEUE : M_START;
            end
          end
          M_QUEUE: begin
            if (leave[s]) begin
              state[s] <= M_START;
            end
          end

          // a clean victim is evicted too, so that no request changes it during the fill; the
          // line is judged only once no install or write in the pipe can still change it
          M_START: begin
            if (pipe_lines[slot_line[s]]) begin
              state[s] <= M_START;
            end else if (hit[s]) begin
              state[s] <= M_RETRY;
            end else if (line_valid[slot_line[s]]) begin
              state[s] <= M_EVICT;
            end else begin
              state[s] <= install[s] ? M_RETRY : M_READ;
            end
          end
          M_EVICT: begin
            if (evict_ready && want_evict[s] && pick_evict == FETCH_W'(unsigned'(s))) begin
              state[s] <= M_EVICT_WAIT;
            end
          end
          M_EVICT_WAIT: begin
            if (evicted_valid && !evicted_direct && evicted_array == victim[s]) begin
              state[s] <= evicted_dirty ? M_WRITE : (install[s] ? M_RETRY : M_READ);
            end
          end
          M_WRITE: begin
            if (mem_wr.req_ready && write_beat == 2'(unsigned'(ARRAY_BEATS - 1))) begin
              state[s] <= install[s] ? M_RETRY : M_READ;
            end
          end
          M_READ: begin
            if (mem_rd.req_ready && pick_read == FETCH_W'(unsigned'(s))) begin
              state[s] <= M_READ_WAIT;
            end
          end
          M_READ_WAIT: begin
            if (mem_rd.rsp_valid && mem_rd.rsp_last &&
                mem_rd.rsp_tag == mem_tag_t'(unsigned'(s))) begin
              state[s] <= M_FILL;
            end
          end
          M_FILL: begin
            if (fill_ready && pick_fill == FETCH_W'(unsigned'(s))) begin
              state[s] <= M_FILL_WAIT;
            end
          end
          M_FILL_WAIT: begin
            if (fill_done && fill_select == request[s].array) begin
              state[s] <= M_RETRY;
            end
          end
          M_RETRY: begin
            if (retry_ready && pick_retry == FETCH_W'(unsigned'(s))) begin
              state[s] <= M_IDLE;
            end
          end
          default: state[s] <= M_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (state[s] == M_IDLE && assign_slot && free_slot == FETCH_W'(unsigned'(s))) begin
        request[s] <= head;
        ahead[s]   <= head_ahead;
      end else begin
        ahead[s] <= ahead[s] & ~idle;
      end
      if (state[s] == M_START && !pipe_lines[slot_line[s]]) begin
        victim[s] <= line_array[slot_line[s]];
        beat[s]   <= '0;
      end
      if (state[s] == M_READ_WAIT && mem_rd.rsp_valid &&
          mem_rd.rsp_tag == mem_tag_t'(unsigned'(s))) begin
        beats[s][beat[s]] <= mem_rd.rsp_data;
        beat[s]           <= beat[s] + 1'b1;
      end
    end
  end

  // write-back of a dirty victim, four beats from the buffer; only one slot or the pipe's own
  // replacement can be writing
  assign writer_busy = |want_write || direct_write;
  assign writer      = pick_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_held  <= 1'b0;
      direct_write <= 1'b0;
    end else begin
      if (writeback_claim) begin
        direct_held <= 1'b1;
      end else if (direct_write && mem_wr.req_ready &&
                   write_beat == 2'(unsigned'(ARRAY_BEATS - 1))) begin
        direct_held <= 1'b0;
      end
      if (evicted_valid && evicted_direct) begin
        direct_write <= 1'b1;
      end else if (direct_write && mem_wr.req_ready &&
                   write_beat == 2'(unsigned'(ARRAY_BEATS - 1))) begin
        direct_write <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evicted_valid && evicted_direct) begin
      direct_array <= evicted_array;
    end
  end

  always_ff @(posedge clk) begin
    if (!writer_busy) begin
      write_beat <= '0;
    end else if (mem_wr.req_ready) begin
      write_beat <= write_beat + 1'b1;
    end
  end

  // the evicted image waits in the buffer until its slot writes it
  always_ff @(posedge clk) begin
    if (evicted_valid) begin
      for (int b = 0; b < ARRAY_BEATS; b++) begin
        image_beats[b] <= evicted_image[b*DATA_W+:DATA_W];
      end
    end
  end

  assign evict_valid = |want_evict;
  assign evict_array = victim[pick_evict];

  assign mem_wr.req_valid = writer_busy;
  assign write_array      = direct_write ? direct_array : victim[writer];
  assign mem_wr.req_addr  = base + (mem_addr_t'(write_array) << 8) +
      (mem_addr_t'(write_beat) << 6);
  assign mem_wr.req_data  = image_beats[write_beat];
  assign mem_wr.req_strb  = '1;
  assign mem_wr.req_ack   = 1'b0;
  assign mem_wr.req_tag   = '0;

  assign mem_rd.req_valid = |want_read;
  assign mem_rd.req_addr  = base + (mem_addr_t'(request[pick_read].array) << 8);
  assign mem_rd.req_beats = mem_beats_t'(unsigned'(ARRAY_BEATS - 1));
  assign mem_rd.req_tag   = mem_tag_t'(pick_read);

  assign fill_valid = |want_fill;
  assign fill_array = request[pick_fill].array;

  // the fill in stage 2 of the pipe takes the image of its own slot
  always_comb begin
    fill_image = seg_array_t'(beats[0]);
    for (int s = 0; s < FETCHES; s++) begin
      if (state[s] == M_FILL_WAIT && request[s].array == fill_select) begin
        fill_image = seg_array_t'(beats[s]);
      end
    end
  end

  assign retry_valid = |want_retry;
  assign retry_req   = request[pick_retry];

  // writes ask for no completion
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_completion;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  assign write_completion = ^{mem_wr.rsp_valid, mem_wr.rsp_tag};

endmodule
