module cro_free_stack
  import cro_pkg::*;
#(
    parameter int PTR_W       = 22,
    parameter int CACHE_DEPTH = 512,
    parameter int REFILL_LOW  = 192,
    parameter int SPILL_HIGH  = 384,
    parameter int TAG_BASE    = 0,
    // 0 keeps one number per entry, so spilled entries hold no run length
    parameter bit COALESCE    = 1'b1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                [  PTR_W:0] cfg_count,
    input  mem_addr_t                       cfg_base,
    input  logic                            init,
    output logic                            alloc_valid,
    input  logic                            alloc_ready,
    output logic                [PTR_W-1:0] alloc_ptr,
    input  logic                            free_valid,
    output logic                            free_ready,
    input  logic                [PTR_W-1:0] free_ptr,
    output logic                [  PTR_W:0] free_count,
    output logic                            empty,
           cro_mem_rd_if.client             mem_rd,
           cro_mem_wr_if.client             mem_wr
);

  // a stack entry is a run of numbers: first number and length minus one
  localparam int RUN_MIN_W = 2;

  // spilled rows are always full, so the dram stack needs 4 bytes per number up to PTR_W 30 and
  // 8 bytes above, where entries are 64 bits wide and eight share a beat
  localparam int ENTRY_W = (PTR_W + RUN_MIN_W <= 32) ? 32 : 64;
  localparam int RUN_W = ENTRY_W - PTR_W;
  localparam int ENTRIES = DATA_W / ENTRY_W;
  localparam int FILL_W = $clog2(ENTRIES + 1);
  localparam int ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam int CACHE_ROWS = CACHE_DEPTH / ENTRIES;
  localparam int ROWS_W = $clog2(CACHE_ROWS + 1);
  localparam int ROW_ADDR_W = $clog2(CACHE_ROWS);
  localparam int SPILL_ROWS = SPILL_HIGH / ENTRIES;
  // enough reads in flight for 128 entries, about one number a cycle over a 120-cycle round trip
  localparam int READS_MAX = 128 / ENTRIES;
  localparam int READS_W = $clog2(READS_MAX + 1);
  localparam int LEVEL_W = ROWS_W + FILL_W + 1;
  localparam int DRAM_ROWS_W = PTR_W + 1;

  typedef struct packed {
    logic [RUN_W-1:0] extra;
    logic [PTR_W-1:0] base;
  } entry_t;

  typedef entry_t [ENTRIES-1:0] row_t;

  if (PTR_W < 1 || PTR_W > 32) begin : g_ptr_width
    $error("cro_free_stack: PTR_W must be between 1 and 32");
  end
  if (CACHE_DEPTH % ENTRIES != 0 || CACHE_ROWS < 4) begin : g_cache_shape
    $error("cro_free_stack: CACHE_DEPTH must be a multiple of %0d, at least four rows", ENTRIES);
  end
  if (REFILL_LOW + 2 * ENTRIES > SPILL_HIGH || SPILL_HIGH > CACHE_DEPTH) begin : g_hysteresis
    $error("cro_free_stack: need REFILL_LOW + %0d <= SPILL_HIGH <= CACHE_DEPTH", 2 * ENTRIES);
  end

  // configuration
  logic      [          PTR_W:0] count_q;
  mem_addr_t                     base_q;

  // bump pointer and run being handed out
  logic      [          PTR_W:0] bump;
  logic                          bump_active;
  logic                          run_valid;
  logic      [        PTR_W-1:0] run_base;
  logic      [        RUN_W-1:0] run_extra;

  // alloc row, ram output row, parked row, free row
  row_t                          a_row;
  logic      [       FILL_W-1:0] a_fill;
  logic                          b_valid;
  row_t                          b_row;
  data_t                         ram_rdata;
  logic                          p_valid;
  row_t                          p_row;
  row_t                          f_row;
  logic      [       FILL_W-1:0] f_used;
  logic                          tail_valid;
  entry_t                        tail;
  logic      [          PTR_W:0] tail_end;

  // cache and dram stack depth
  logic      [       ROWS_W-1:0] cache_rows;
  logic      [  DRAM_ROWS_W-1:0] dram_rows;
  logic      [      READS_W-1:0] reads_out;
  logic      [      READS_W-1:0] stale;

  // output pair
  logic                          out_valid;
  logic      [        PTR_W-1:0] out_ptr;
  logic                          skid_valid;
  logic      [        PTR_W-1:0] skid_ptr;

  logic                          rd_req_valid;
  mem_addr_t                     rd_req_addr;
  logic                          wr_req_valid;
  mem_addr_t                     wr_req_addr;

  logic                          alloc_fire;
  logic                          free_fire;
  logic                          produce;
  logic      [        PTR_W-1:0] produce_ptr;
  logic                          run_fire;
  logic                          run_load;
  logic                          a_pop;
  logic      [ENTRY_INDEX_W-1:0] a_last;
  logic                          a_empty_next;
  logic                          take_b;
  logic                          take_p;
  logic                          take_f;
  logic                          b_read;
  logic                          p_locked;
  logic                          p_free;
  logic                          p_to_ram;
  logic                          p_spill;
  logic                          spill_level;
  logic                          ram_space;
  logic                          refill_level;
  logic                          refill_raise;
  logic                          rsp_hit;
  logic                          rsp_push;
  logic                          f_full;
  logic                          extends_tail;
  logic                          coalesce;
  row_t                          f_row_all;
  entry_t                        new_entry;
  logic                          ram_we;
  logic      [   ROW_ADDR_W-1:0] ram_waddr;
  data_t                         ram_wdata;
  logic      [   ROW_ADDR_W-1:0] ram_raddr;
  logic      [  DRAM_ROWS_W-1:0] dram_top;
  logic      [          PTR_W:0] free_count_next;

  // ports
  assign alloc_valid = out_valid && !init;
  assign alloc_ptr = out_ptr;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign f_full = tail_valid && (f_used == FILL_W'(unsigned'(ENTRIES - 1)));
  assign p_locked = wr_req_valid;
  assign free_ready = rst_n && !init && !(f_full && (p_valid || p_locked));
  assign free_fire = free_valid && free_ready;

  // produce into the output pair, bump pointer first
  assign bump_active = bump != count_q;
  assign produce = !skid_valid && !init && (bump_active || run_valid);
  assign produce_ptr = bump_active ? bump[PTR_W-1:0] : run_base;
  assign run_fire = produce && !bump_active;
  assign run_load = !run_valid || (run_fire && (run_extra == '0));
  assign a_pop = run_load && (a_fill != '0);
  assign a_last = ENTRY_INDEX_W'(a_fill - FILL_W'(1'b1));
  assign a_empty_next = (a_fill == '0) || ((a_fill == FILL_W'(1'b1)) && a_pop);

  // alloc row sources in order: cache, parked row, free row
  assign take_b = a_empty_next && b_valid;
  assign take_p = a_empty_next && !b_valid && p_valid && !p_locked;
  assign b_read = (!b_valid || take_b) && (cache_rows != '0);
  // Leave the tail alone while a free extends it and the output still holds a number. Taking it
  // then would split the run and bury its rest under later frees.
  assign extends_tail = COALESCE && free_fire && tail_valid && (tail_end == {1'b0, free_ptr}) &&
      (tail.extra != '1);
  assign take_f = a_empty_next && !b_valid && !(p_valid && !p_locked) && tail_valid &&
      (cache_rows == '0) && !(extends_tail && out_valid);

  always_comb begin
    f_row_all = f_row;
    f_row_all[ENTRY_INDEX_W'(f_used)] = tail;
  end

  // parked row goes to the cache, or to dram once the cache is high
  assign rsp_hit = mem_rd.rsp_valid && (mem_rd.rsp_tag == mem_tag_t'(unsigned'(TAG_BASE)));
  assign rsp_push = rsp_hit && (stale == '0);
  assign p_free = p_valid && !p_locked && !take_p && !init;
  assign spill_level = cache_rows >= ROWS_W'(unsigned'(SPILL_ROWS));
  assign ram_space = ({1'b0, cache_rows} + (ROWS_W + 1)'(reads_out)) < (ROWS_W + 1)'(unsigned'(CACHE_ROWS));
  assign p_to_ram = p_free && !rsp_push && ram_space && (!spill_level || (reads_out != '0));
  assign p_spill = p_free && spill_level && (reads_out == '0);

  // refill while the cache and reads in flight sit below the low mark
  assign refill_level = (LEVEL_W'(cache_rows) + LEVEL_W'(reads_out) + LEVEL_W'(p_to_ram))
      * LEVEL_W'(unsigned'(ENTRIES)) < LEVEL_W'(unsigned'(REFILL_LOW));
  assign refill_raise = !init && !rd_req_valid && !wr_req_valid && !p_spill && (stale == '0) &&
      (dram_rows != '0) && (reads_out != READS_W'(unsigned'(READS_MAX))) && refill_level;

  // cache ram
  assign ram_we = rsp_push || p_to_ram;
  assign ram_waddr = ROW_ADDR_W'(cache_rows - ROWS_W'(b_read));
  assign ram_wdata = rsp_push ? mem_rd.rsp_data : data_t'(p_row);
  assign ram_raddr = ROW_ADDR_W'(cache_rows - ROWS_W'(1'b1));

  assign b_row = row_t'(ram_rdata);

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(CACHE_ROWS)
  ) u_cache (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (b_read),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // configuration, bump pointer, counters
  assign free_count_next = free_count + (PTR_W + 1)'(free_fire) - (PTR_W + 1)'(alloc_fire);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      count_q    <= cfg_count;
      base_q     <= cfg_base;
      bump       <= '0;
      free_count <= cfg_count;
      empty      <= cfg_count == '0;
    end else begin
      if (produce && bump_active) begin
        bump <= bump + (PTR_W + 1)'(1'b1);
      end
      free_count <= free_count_next;
      empty      <= free_count_next == '0;
    end
  end

  // output pair
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (alloc_ready || !out_valid) begin
      out_valid  <= skid_valid || produce;
      skid_valid <= 1'b0;
    end else if (produce) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_ready || !out_valid) begin
      out_ptr <= skid_valid ? skid_ptr : produce_ptr;
    end else if (produce) begin
      skid_ptr <= produce_ptr;
    end
  end

  // run and alloc row
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      run_valid <= 1'b0;
      a_fill    <= '0;
    end else begin
      if (a_pop) begin
        run_valid <= 1'b1;
      end else if (run_load) begin
        run_valid <= 1'b0;
      end
      if (take_b || take_p) begin
        a_fill <= FILL_W'(unsigned'(ENTRIES));
      end else if (take_f) begin
        a_fill <= f_used + FILL_W'(1'b1);
      end else if (a_pop) begin
        a_fill <= a_fill - FILL_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_pop) begin
      run_base  <= a_row[a_last].base;
      run_extra <= a_row[a_last].extra;
    end else if (run_fire) begin
      run_base  <= run_base + PTR_W'(1'b1);
      run_extra <= run_extra - RUN_W'(1'b1);
    end
    if (take_b) begin
      a_row <= b_row;
    end else if (take_p) begin
      a_row <= p_row;
    end else if (take_f) begin
      a_row <= f_row_all;
    end
  end

  // free row with the newest run kept apart for coalescing
  assign coalesce  = extends_tail && !take_f;
  assign new_entry = '{extra: '0, base: free_ptr};

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      f_used     <= '0;
      tail_valid <= 1'b0;
    end else if (free_fire && !coalesce) begin
      tail_valid <= 1'b1;
      if (take_f || f_full) begin
        f_used <= '0;
      end else if (tail_valid) begin
        f_used <= f_used + FILL_W'(1'b1);
      end
    end else if (take_f) begin
      f_used     <= '0;
      tail_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_fire && coalesce) begin
      tail.extra <= tail.extra + RUN_W'(1'b1);
      tail_end   <= tail_end + (PTR_W + 1)'(1'b1);
    end else if (free_fire) begin
      tail     <= new_entry;
      tail_end <= {1'b0, free_ptr} + (PTR_W + 1)'(1'b1);
      if (tail_valid && !take_f && !f_full) begin
        f_row[ENTRY_INDEX_W'(f_used)] <= tail;
      end
    end
  end

  // parked row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else if (init) begin
      p_valid <= 1'b0;
    end else if (free_fire && !coalesce && f_full && !take_f) begin
      p_valid <= 1'b1;
    end else if (take_p || p_to_ram || (p_locked && mem_wr.req_ready)) begin
      p_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_fire && !coalesce && f_full && !take_f) begin
      p_row <= f_row_all;
    end
  end

  // cache occupancy and ram output row
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      cache_rows <= '0;
      b_valid    <= 1'b0;
    end else begin
      cache_rows <= cache_rows + ROWS_W'(ram_we) - ROWS_W'(b_read);
      if (b_read) begin
        b_valid <= 1'b1;
      end else if (take_b) begin
        b_valid <= 1'b0;
      end
    end
  end

  // dram stack, one row per beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dram_rows    <= '0;
      reads_out    <= '0;
      stale        <= '0;
      rd_req_valid <= 1'b0;
      wr_req_valid <= 1'b0;
    end else begin
      reads_out <= reads_out + READS_W'(refill_raise) - READS_W'(rsp_hit);

      // reads issued before an init are dropped on return
      if (init) begin
        stale <= reads_out - READS_W'(rsp_hit);
      end else if (rsp_hit && (stale != '0)) begin
        stale <= stale - READS_W'(1'b1);
      end

      if (init) begin
        dram_rows <= '0;
      end else if (p_spill) begin
        dram_rows <= dram_rows + DRAM_ROWS_W'(1'b1);
      end else if (refill_raise) begin
        dram_rows <= dram_rows - DRAM_ROWS_W'(1'b1);
      end

      // a request raised before an init still completes its handshake
      if (refill_raise) begin
        rd_req_valid <= 1'b1;
      end else if (mem_rd.req_ready) begin
        rd_req_valid <= 1'b0;
      end
      if (p_spill) begin
        wr_req_valid <= 1'b1;
      end else if (mem_wr.req_ready) begin
        wr_req_valid <= 1'b0;
      end
    end
  end

  assign dram_top = dram_rows - DRAM_ROWS_W'(1'b1);

  always_ff @(posedge clk) begin
    if (refill_raise) begin
      rd_req_addr <= base_q + (mem_addr_t'(dram_top) << BEAT_BYTES_W);
    end
    if (p_spill) begin
      wr_req_addr <= base_q + (mem_addr_t'(dram_rows) << BEAT_BYTES_W);
    end
  end

  // memory requests
  assign mem_rd.req_valid = rd_req_valid;
  assign mem_rd.req_addr  = rd_req_addr;
  assign mem_rd.req_beats = '0;
  assign mem_rd.req_tag   = mem_tag_t'(unsigned'(TAG_BASE));

  assign mem_wr.req_valid = wr_req_valid;
  assign mem_wr.req_addr  = wr_req_addr;
  assign mem_wr.req_data  = data_t'(p_row);
  assign mem_wr.req_strb  = '1;
  assign mem_wr.req_ack   = 1'b0;
  assign mem_wr.req_tag   = mem_tag_t'(unsigned'(TAG_BASE));

endmodule
