module cro_csr_events
  import cro_pkg::*;
  import cro_csr_pkg::*;
#(
    parameter  int SOURCES = 8,
    localparam int COUNT_W = CSR_EVENT_COUNT_W,
    localparam int LOST_W  = $clog2(SOURCES + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic   [SOURCES-1:0] in_valid,
    input  event_t [SOURCES-1:0] in_data,
    input  logic                 pop,
    output logic   [COUNT_W-1:0] count,
    output logic   [ LOST_W-1:0] accepted,
    output logic   [ LOST_W-1:0] lost,
    output logic                 pop_taken,
    output event_t               popped
);

  localparam int DEPTH = CSR_EVENT_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BANK_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int BANKS = 1 << BANK_W;
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_W = PTR_W - BANK_W;
  localparam int SPACE_W = COUNT_W + 1;

  logic   [SOURCES-1:0] valid_q;
  event_t [SOURCES-1:0] data_q;
  logic   [  PTR_W-1:0] head;
  logic   [  PTR_W-1:0] tail;

  // input stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  // rank among this cycle's events
  logic [SOURCES-1:0][LOST_W-1:0] rank;
  logic [LOST_W-1:0] raised;
  logic [SPACE_W-1:0] space;

  always_comb begin
    raised = '0;
    for (int s = 0; s < SOURCES; s++) begin
      rank[s] = raised;
      raised  = raised + LOST_W'(valid_q[s]);
    end
  end

  // A pop frees its entry for a push in the same cycle. On a full queue that push writes the
  // slot the pop reads, which is safe because the ram returns the old entry.
  assign pop_taken = pop && (count != '0);
  assign space = SPACE_W'(unsigned'(DEPTH)) - SPACE_W'(count) + SPACE_W'(pop_taken);
  assign accepted = (SPACE_W'(raised) <= space) ? raised : LOST_W'(space);

  // event of rank r goes to slot tail + r, so each bank takes at most one
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0][ROW_W-1:0] bank_write_row;
  event_t [BANKS-1:0] bank_write_data;
  logic [BANKS-1:0] bank_read;
  event_t [BANKS-1:0] bank_read_data;
  logic [BANK_W-1:0] tail_bank;
  logic [ROW_W-1:0] tail_row;

  assign tail_bank = tail[BANK_W-1:0];
  assign tail_row  = tail[PTR_W-1:BANK_W];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] bank;
      logic [BANK_W-1:0] offset;
      bank               = BANK_W'(unsigned'(b));
      offset             = bank - tail_bank;
      bank_write[b]      = (LOST_W + 1)'(offset) < (LOST_W + 1)'(accepted);
      bank_write_row[b]  = tail_row + ROW_W'(bank < tail_bank);
      bank_write_data[b] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (valid_q[s] && ((LOST_W + 1)'(rank[s]) == (LOST_W + 1)'(offset))) begin
          bank_write_data[b] = data_q[s];
        end
      end
      bank_read[b] = pop_taken && (head[BANK_W-1:0] == bank);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cro_ram_1r1w #(
        .WIDTH($bits(event_t)),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (bank_write[b]),
        .waddr(bank_write_row[b]),
        .wdata(bank_write_data[b]),
        .re   (bank_read[b]),
        .raddr(head[PTR_W-1:BANK_W]),
        .rdata(bank_read_data[b])
    );
  end

  // pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      lost  <= '0;
    end else begin
      head  <= head + PTR_W'(pop_taken);
      tail  <= tail + PTR_W'(accepted);
      count <= count + COUNT_W'(accepted) - COUNT_W'(pop_taken);
      lost  <= raised - accepted;
    end
  end

  // popped entry, zero after a pop of an empty queue
  logic read_pending;
  logic [BANK_W-1:0] read_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_bank    <= '0;
      popped       <= '0;
    end else begin
      read_pending <= pop_taken;
      if (pop_taken) begin
        read_bank <= head[BANK_W-1:0];
      end
      if (read_pending) begin
        popped <= bank_read_data[read_bank];
      end else if (pop && !pop_taken) begin
        popped <= '0;
      end
    end
  end

endmodule
