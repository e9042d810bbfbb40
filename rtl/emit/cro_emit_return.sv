module cro_emit_return
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         burst_end,
    input logic         burst_replay,
    input cache_index_t burst_index,
    input data_t        history,
    input count_t       history_count,

    input logic         rsp_valid,
    input logic         rsp_mode,
    input cache_index_t rsp_index,

    input  logic  ctx_tvalid,
    output logic  ctx_tready,
    input  data_t ctx_tdata,

    output logic                             update_replay_valid,
    output logic                             outstanding_in_ready,
    output logic                             outstanding_valid,
    output logic [$clog2(OUTSTANDING+1)-1:0] outstanding_count,
    output logic                             return_pop,

    output logic         update_valid,
    input  logic         update_ready,
    output cache_index_t update_index,
    output data_t        update_data,
    output logic         update_mode,
    output count_t       update_count
);

  // replay write-back at the end of a replay-mode burst
  data_t replay_data;
  count_t replay_count;
  cache_index_t replay_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_replay_valid <= 1'b0;
    end else if (burst_end && burst_replay) begin
      update_replay_valid <= 1'b1;
    end else if (update_ready) begin
      update_replay_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_end) begin
      replay_data  <= history;
      replay_count <= history_count;
      replay_index <= burst_index;
    end
  end

  // context returns, paired with bursts in order
  cache_index_t outstanding_index;
  logic return_valid;
  data_t return_data;
  logic [1:0] return_count;

  cro_fifo #(
      .WIDTH(CACHE_INDEX_W),
      .DEPTH(OUTSTANDING)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid && !rsp_mode),
      .in_ready (outstanding_in_ready),
      .in_data  (rsp_index),
      .out_valid(outstanding_valid),
      .out_ready(return_pop && outstanding_valid),
      .out_data (outstanding_index),
      .count    (outstanding_count)
  );

  cro_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(2)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_tvalid),
      .in_ready (ctx_tready),
      .in_data  (ctx_tdata),
      .out_valid(return_valid),
      .out_ready(return_pop),
      .out_data (return_data),
      .count    (return_count)
  );

  // a return with no burst waiting for it is dropped
  assign return_pop = return_valid && !update_replay_valid && (!outstanding_valid || update_ready);

  always_comb begin
    if (update_replay_valid) begin
      update_valid = 1'b1;
      update_index = replay_index;
      update_data  = replay_data;
      update_mode  = 1'b1;
      update_count = replay_count;
    end else begin
      update_valid = return_valid && outstanding_valid;
      update_index = outstanding_index;
      update_data  = return_data;
      update_mode  = 1'b0;
      update_count = '0;
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the buffer occupancy is read by the checker
  logic unused;
  assign unused = ^return_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
