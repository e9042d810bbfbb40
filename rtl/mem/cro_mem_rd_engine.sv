module cro_mem_rd_engine
  import cro_pkg::*;
#(
    localparam int READ_ID_W = $clog2(READS_IN_FLIGHT),
    localparam int WID_W     = MEM_ID_W - 1,
    localparam int CLIENT_W  = $clog2(MEM_CLIENTS),
    localparam int COUNT_W   = $clog2(READS_IN_FLIGHT + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      issue_valid,
    output logic                      issue_ready,
    input  mem_addr_t                 issue_addr,
    input  mem_beats_t                issue_beats,
    input  logic       [CLIENT_W-1:0] issue_client,
    input  mem_tag_t                  issue_tag,
    input  logic       [   WID_W-1:0] issue_wid,
    output logic                      ar_out_waiting,
    output logic       [   WID_W-1:0] ar_out_wid,
    output logic                      ar_skid_waiting,
    output logic       [   WID_W-1:0] ar_skid_wid,
    output logic       [MEM_ID_W-1:0] arid,
    output mem_addr_t                 araddr,
    output logic       [         7:0] arlen,
    output logic       [         2:0] arsize,
    output logic       [         1:0] arburst,
    output logic                      arvalid,
    input  logic                      arready,
    input  logic       [MEM_ID_W-1:0] rid,
    input  data_t                     rdata,
    input  logic       [         1:0] rresp,
    input  logic                      rlast,
    input  logic                      rvalid,
    output logic                      rready,
    output logic                      beat_valid,
    output logic       [CLIENT_W-1:0] beat_client,
    output mem_tag_t                  beat_tag,
    output data_t                     beat_data,
    output logic                      beat_last,
    input  logic                      beat_taken,
    output logic       [ COUNT_W-1:0] in_flight,
    output logic                      error
);

  localparam int AR_W = WID_W + READ_ID_W + MEM_ADDR_W + MEM_BEATS_W;
  localparam int R_W = READ_ID_W + DATA_W + 1;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_BYTES_W);
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic alloc_ready;
  logic [READ_ID_W-1:0] alloc_id;
  logic ar_in_valid;
  logic ar_in_ready;
  logic [READ_ID_W-1:0] ar_slot;
  mem_beats_t ar_beats;

  logic r_out_valid;
  logic r_out_ready;
  logic [READ_ID_W-1:0] r_id;
  data_t r_data;
  logic r_last;
  logic r_load;
  logic [READ_ID_W-1:0] beat_slot;

  // address issue
  assign ar_in_valid = issue_valid && alloc_ready;
  assign issue_ready = alloc_ready && ar_in_ready;

  cro_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid),
      .in_ready (ar_in_ready),
      .in_data  ({issue_wid, alloc_id, issue_addr, issue_beats}),
      .out_valid(arvalid),
      .out_ready(arready),
      .out_data ({ar_out_wid, ar_slot, araddr, ar_beats})
  );

  // reads still short of their ar handshake next cycle. the skid entry is always the latest push
  always_ff @(posedge clk) begin
    if (ar_in_valid && ar_in_ready) begin
      ar_skid_wid <= issue_wid;
    end
  end

  assign ar_out_waiting  = arvalid && !arready;
  assign ar_skid_waiting = !ar_in_ready;

  assign arid    = MEM_ID_W'(ar_slot);
  assign arlen   = 8'(ar_beats);
  assign arsize  = SIZE_BEAT;
  assign arburst = BURST_INCR;

  // error responses, a write id counts as one
  assign error   = rvalid && rready && ((rresp != 2'b00) || rid[MEM_ID_W-1]);

  // read data capture
  cro_skid #(
      .WIDTH(R_W)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rvalid),
      .in_ready (rready),
      .in_data  ({rid[READ_ID_W-1:0], rdata, rlast}),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data ({r_id, r_data, r_last})
  );

  // beat stage, its client and tag come from the table one cycle after the load
  assign r_out_ready = !beat_valid || beat_taken;
  assign r_load = r_out_valid && r_out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (r_out_ready) begin
      beat_valid <= r_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      beat_slot <= r_id;
      beat_data <= r_data;
      beat_last <= r_last;
    end
  end

  cro_mem_tag_table u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_ready  (alloc_ready),
      .alloc_id     (alloc_id),
      .alloc        (ar_in_valid && ar_in_ready),
      .alloc_client (issue_client),
      .alloc_tag    (issue_tag),
      .lookup       (r_load),
      .lookup_id    (r_id),
      .lookup_client(beat_client),
      .lookup_tag   (beat_tag),
      .release_valid(beat_valid && beat_taken && beat_last),
      .release_id   (beat_slot),
      .in_flight    (in_flight)
  );

endmodule
