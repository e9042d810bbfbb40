module cro_fcache_data
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // reads return one cycle later, with queued writes forwarded
    input  way_mask_t    read,
    input  fcache_set_t  read_set,
    output flow_record_t record        [FCACHE_WAYS],
    // two writes a cycle
    input  logic         write_a,
    input  fcache_set_t  write_a_set,
    input  way_t         write_a_way,
    input  flow_record_t write_a_record,
    input  logic         write_b,
    input  fcache_set_t  write_b_set,
    input  way_t         write_b_way,
    input  flow_record_t write_b_record,
    output logic         pressure
);

  // each way is split by the set's low bit, so a read and a write-back meet less often
  localparam int HALVES = 2;
  localparam int BANKS = FCACHE_WAYS * HALVES;
  localparam int ROWS = FCACHE_SETS / HALVES;
  localparam int ROW_W = FCACHE_SET_W - 1;
  localparam int COUNT_W = $clog2(WRITE_QUEUE + 1);
  localparam int PTR_W = $clog2(WRITE_QUEUE);

  typedef logic [ROW_W-1:0] row_t;

  logic         [BANKS-1:0] high;
  flow_record_t             bank_record[BANKS];
  logic                     read_half;
  row_t                     read_row;

  assign read_row = read_set[FCACHE_SET_W-1:1];

  always_ff @(posedge clk) begin
    read_half <= read_set[0];
  end

  for (genvar w = 0; w < FCACHE_WAYS; w++) begin : g_way
    assign record[w] = bank_record[w*HALVES+int'(read_half)];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    row_t                       queue_row     [WRITE_QUEUE];
    flow_record_t               queue_record  [WRITE_QUEUE];
    logic         [  PTR_W-1:0] head;
    logic         [COUNT_W-1:0] count;
    logic         [  PTR_W-1:0] slot_a;
    logic         [  PTR_W-1:0] slot_b;
    logic                       bank_read;
    logic                       push_a;
    logic                       push_b;
    logic                       drain;
    logic                       ram_req;
    row_t                       ram_addr;
    flow_record_t               ram_rdata;
    logic                       newest_found;
    logic         [  PTR_W-1:0] newest;
    logic                       forward_valid;
    logic         [  PTR_W-1:0] forward_slot;

    assign bank_read = read[b/HALVES] && read_set[0] == 1'(unsigned'(b % HALVES));
    assign push_a = write_a && write_a_way == way_t'(b / HALVES) &&
        write_a_set[0] == 1'(unsigned'(b % HALVES));
    assign push_b = write_b && write_b_way == way_t'(b / HALVES) &&
        write_b_set[0] == 1'(unsigned'(b % HALVES));
    assign slot_a = head + PTR_W'(count);
    assign slot_b = slot_a + PTR_W'(push_a);

    // the queue drains into the bank in cycles without a read
    assign drain = (count != '0) && !bank_read;
    assign ram_req = bank_read || drain;
    assign ram_addr = bank_read ? read_row : queue_row[head];

    cro_ram_1rw #(
        .WIDTH(RECORD_W),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .req  (ram_req),
        .we   (!bank_read),
        .addr (ram_addr),
        .wdata(queue_record[head]),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head  <= '0;
        count <= '0;
      end else begin
        if (drain) begin
          head <= head + PTR_W'(1'b1);
        end
        count <= count + COUNT_W'(push_a) + COUNT_W'(push_b) - COUNT_W'(drain);
      end
    end

    always_ff @(posedge clk) begin
      for (int p = 0; p < WRITE_QUEUE; p++) begin
        if (push_b && slot_b == PTR_W'(unsigned'(p))) begin
          queue_row[p]    <= write_b_set[FCACHE_SET_W-1:1];
          queue_record[p] <= write_b_record;
        end else if (push_a && slot_a == PTR_W'(unsigned'(p))) begin
          queue_row[p]    <= write_a_set[FCACHE_SET_W-1:1];
          queue_record[p] <= write_a_record;
        end
      end
    end

    // newest write of the line read, counting the writes queued in the read cycle itself
    always_comb begin
      newest_found = 1'b0;
      newest       = '0;
      for (int i = 0; i < WRITE_QUEUE; i++) begin
        if (COUNT_W'(unsigned'(i)) < count && queue_row[head+PTR_W'(unsigned'(i))] == read_row) begin
          newest_found = 1'b1;
          newest       = head + PTR_W'(unsigned'(i));
        end
      end
      if (push_a && write_a_set[FCACHE_SET_W-1:1] == read_row) begin
        newest_found = 1'b1;
        newest       = slot_a;
      end
      if (push_b && write_b_set[FCACHE_SET_W-1:1] == read_row) begin
        newest_found = 1'b1;
        newest       = slot_b;
      end
    end

    // the slot is picked a cycle ahead so that only one mux follows the bank
    always_ff @(posedge clk) begin
      forward_valid <= newest_found;
      forward_slot  <= newest;
    end

    assign bank_record[b] = forward_valid ? queue_record[forward_slot] : ram_rdata;
    assign high[b] = count >= COUNT_W'(unsigned'(WRITE_QUEUE_HIGH));
  end

  assign pressure = high != '0;

endmodule
