module cro_emit_slot
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input mem_addr_t base_context,

    input  logic         read_valid,
    output logic         read_space,
    input  dir_key_t     read_key,
    input  cache_index_t read_index,

    input  logic     [WRITE_QUEUES-1:0] write_valid,
    output logic     [WRITE_QUEUES-1:0] write_ready,
    input  dir_key_t [WRITE_QUEUES-1:0] write_key,
    input  data_t    [WRITE_QUEUES-1:0] write_data,

    cro_mem_rd_if.client mem_rd,
    cro_mem_wr_if.client mem_wr,

    output logic         fill_valid,
    output cache_index_t fill_index,
    output data_t        fill_data
);

  localparam int READS = 8;
  localparam int WRITES = 8;
  localparam int ORDER_W = $clog2(WRITES) + 2;
  localparam int SLOT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic [ORDER_W-1:0] order_t;

  typedef struct packed {
    dir_key_t                  key;
    cache_index_t              index;
    order_t [WRITE_QUEUES-1:0] after;
  } read_t;

  typedef struct packed {
    dir_key_t key;
    data_t    data;
  } write_t;

  function automatic mem_addr_t slot_address(mem_addr_t base, dir_key_t key);
    return base + (mem_addr_t'(key) << SLOT_SHIFT);
  endfunction

  // writes in update order, one queue per data ram bank, so writes of one slot stay in order
  logic [WRITE_QUEUES-1:0] write_head_valid;
  logic [WRITE_QUEUES-1:0] write_pop;
  write_t [WRITE_QUEUES-1:0] write_head;
  logic [WRITE_QUEUES-1:0][$clog2(WRITES+1)-1:0] write_count;
  order_t [WRITE_QUEUES-1:0] writes_queued;
  order_t [WRITE_QUEUES-1:0] writes_issued;
  order_t [WRITE_QUEUES-1:0] writes_before;
  logic write_turn;
  logic write_pick;

  for (genvar q = 0; q < WRITE_QUEUES; q++) begin : g_writes
    cro_fifo #(
        .WIDTH($bits(write_t)),
        .DEPTH(WRITES)
    ) u_writes (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (write_valid[q]),
        .in_ready (write_ready[q]),
        .in_data  ({write_key[q], write_data[q]}),
        .out_valid(write_head_valid[q]),
        .out_ready(write_pop[q]),
        .out_data (write_head[q]),
        .count    (write_count[q])
    );

    assign write_pop[q] = mem_wr.req_valid && mem_wr.req_ready && (write_pick == 1'(unsigned'(q)));
    assign writes_before[q] = writes_queued[q] + order_t'(write_valid[q] && write_ready[q]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        writes_queued[q] <= '0;
        writes_issued[q] <= '0;
      end else begin
        writes_queued[q] <= writes_before[q];
        writes_issued[q] <= writes_issued[q] + order_t'(write_pop[q]);
      end
    end
  end

  // the queues take turns at the write channel
  assign write_pick = write_head_valid[write_turn] ? write_turn : !write_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_turn <= 1'b0;
    end else if (mem_wr.req_valid && mem_wr.req_ready) begin
      write_turn <= !write_pick;
    end
  end

  assign mem_wr.req_valid = rst_n && (write_head_valid != '0);
  assign mem_wr.req_addr  = slot_address(base_context, write_head[write_pick].key);
  assign mem_wr.req_data  = write_head[write_pick].data;
  assign mem_wr.req_strb  = '1;
  assign mem_wr.req_ack   = 1'b0;
  assign mem_wr.req_tag   = '0;

  // a read waits for every write queued before it, because cro_mem orders a read only behind
  // writes it has already accepted
  logic read_head_valid;
  logic read_pop;
  read_t read_head;
  logic read_in_ready;
  logic [$clog2(READS+1)-1:0] read_count;
  logic read_clear;

  cro_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(READS)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (read_in_ready),
      .in_data  ({read_key, read_index, writes_before}),
      .out_valid(read_head_valid),
      .out_ready(read_pop),
      .out_data (read_head),
      .count    (read_count)
  );

  assign read_space = read_in_ready;
  always_comb begin
    read_clear = 1'b1;
    for (int q = 0; q < WRITE_QUEUES; q++) begin
      if ((writes_issued[q] - read_head.after[q]) >= order_t'(1 << (ORDER_W - 1))) begin
        read_clear = 1'b0;
      end
    end
  end

  assign mem_rd.req_valid = rst_n && read_head_valid && read_clear;
  assign mem_rd.req_addr  = slot_address(base_context, read_head.key);
  assign mem_rd.req_beats = '0;
  assign mem_rd.req_tag   = mem_tag_t'(read_head.index);
  assign read_pop         = mem_rd.req_valid && mem_rd.req_ready;

  // fills
  assign fill_valid       = mem_rd.rsp_valid;
  assign fill_index       = cache_index_t'(mem_rd.rsp_tag);
  assign fill_data        = mem_rd.rsp_data;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // single-beat reads and fire-and-forget writes, and the occupancy read by the checker
  logic unused;
  assign unused = mem_rd.rsp_last ^ mem_wr.rsp_valid ^ (^mem_wr.rsp_tag) ^ (^write_count)
      ^ (^read_count);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
