module cro_mem_wr_engine
  import cro_pkg::*;
#(
    parameter  int WRITE_BEATS = 32,
    localparam int WID_W       = MEM_ID_W - 1,
    localparam int BEAT_W      = $clog2(WRITE_BEATS + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      w_push,
    input  data_t                     w_push_data,
    input  keep_t                     w_push_strb,
    input  logic                      w_push_last,
    input  logic                      aw_push,
    input  mem_addr_t                 aw_push_addr,
    input  mem_beats_t                aw_push_beats,
    input  logic       [   WID_W-1:0] aw_push_wid,
    output logic       [  BEAT_W-1:0] w_count,
    output logic       [MEM_ID_W-1:0] awid,
    output mem_addr_t                 awaddr,
    output logic       [         7:0] awlen,
    output logic       [         2:0] awsize,
    output logic       [         1:0] awburst,
    output logic                      awvalid,
    input  logic                      awready,
    output data_t                     wdata,
    output keep_t                     wstrb,
    output logic                      wlast,
    output logic                      wvalid,
    input  logic                      wready,
    input  logic       [MEM_ID_W-1:0] bid,
    input  logic       [         1:0] bresp,
    input  logic                      bvalid,
    output logic                      bready,
    output logic                      done,
    output logic       [   WID_W-1:0] done_wid,
    output logic                      error
);

  localparam int W_W = DATA_W + KEEP_W + 1;
  localparam int AW_W = MEM_ADDR_W + MEM_BEATS_W + WID_W;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_BYTES_W);
  localparam logic [1:0] BURST_INCR = 2'b01;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the upstream credit rule keeps both fifos from filling, the checker asserts it
  logic w_in_ready;
  logic aw_in_ready;
  logic [BEAT_W-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  logic w_out_valid;
  logic w_out_ready;
  mem_beats_t aw_beats;
  logic [WID_W-1:0] aw_wid;
  logic [BEAT_W-1:0] w_credit;
  logic aw_sent;
  logic w_burst_sent;

  // whole bursts only: the address entry is pushed with the burst's last beat
  cro_fifo #(
      .WIDTH(W_W),
      .DEPTH(WRITE_BEATS)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({w_push_data, w_push_strb, w_push_last}),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data ({wdata, wstrb, wlast}),
      .count    (w_count)
  );

  cro_fifo #(
      .WIDTH(AW_W),
      .DEPTH(WRITE_BEATS)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  ({aw_push_addr, aw_push_beats, aw_push_wid}),
      .out_valid(awvalid),
      .out_ready(awready),
      .out_data ({awaddr, aw_beats, aw_wid}),
      .count    (aw_count)
  );


  assign awid         = {1'b1, aw_wid};
  assign awlen        = 8'(aw_beats);
  assign awsize       = SIZE_BEAT;
  assign awburst      = BURST_INCR;

  // data of a burst follows its address
  assign aw_sent      = awvalid && awready;
  assign w_burst_sent = wvalid && wready && wlast;
  assign wvalid       = w_out_valid && (w_credit != '0);
  assign w_out_ready  = wready && (w_credit != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_credit <= '0;
    end else begin
      w_credit <= w_credit + BEAT_W'(aw_sent) - BEAT_W'(w_burst_sent);
    end
  end

  // responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      done   <= 1'b0;
    end else begin
      bready <= 1'b1;
      done   <= bvalid && bready;
    end
  end

  assign error = bvalid && bready && ((bresp != 2'b00) || !bid[MEM_ID_W-1]);

  always_ff @(posedge clk) begin
    done_wid <= bid[WID_W-1:0];
  end

endmodule
