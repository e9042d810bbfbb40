module cro_buf_stage
  import cro_buf_pkg::*;
#(
    parameter  int PTR_W   = 23,
    parameter  int DEPTH   = 96,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [RESERVERS-1:0]              owe_valid,
    input  logic [RESERVERS-1:0][COUNT_W-1:0] owe_count,
    output logic [RESERVERS-1:0][COUNT_W-1:0] owed,
    output logic [RESERVERS-1:0][COUNT_W-1:0] held,
    input  logic                              alloc_valid,
    output logic                              alloc_ready,
    input  logic [    PTR_W-1:0]              alloc_ptr,
    input  logic [RESERVERS-1:0]              pop,
    output logic [RESERVERS-1:0][  PTR_W-1:0] ptr
);

  logic [RESERVERS-1:0]              wants;
  logic                              pick;
  logic                              last;
  logic [RESERVERS-1:0]              push;
  logic [RESERVERS-1:0][COUNT_W-1:0] queued;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-variable
  logic [RESERVERS-1:0]              push_ready;
  logic [RESERVERS-1:0]              staged;
  // slang lint_on unused-but-set-variable
  /* verilator lint_on UNUSEDSIGNAL */

  // alternate between clients that are owed numbers
  for (genvar c = 0; c < RESERVERS; c++) begin : g_wants
    assign wants[c] = owed[c] != '0;
  end

  assign pick        = (wants[0] && wants[1]) ? !last : wants[1];
  assign alloc_ready = wants != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= 1'b0;
    end else if (alloc_valid && alloc_ready) begin
      last <= pick;
    end
  end

  for (genvar c = 0; c < RESERVERS; c++) begin : g_client
    assign push[c] = alloc_valid && alloc_ready && (pick == (c != 0));

    // owed numbers leave the stack in decision order
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed[c] <= '0;
      end else begin
        owed[c] <= owed[c] + (owe_valid[c] ? owe_count[c] : '0) - COUNT_W'(push[c]);
      end
    end

    cro_fifo #(
        .WIDTH(PTR_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[c]),
        .in_ready (push_ready[c]),
        .in_data  (alloc_ptr),
        .out_valid(staged[c]),
        .out_ready(pop[c]),
        .out_data (ptr[c]),
        .count    (queued[c])
    );

    assign held[c] = queued[c] + owed[c];
  end

endmodule
