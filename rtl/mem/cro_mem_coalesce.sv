module cro_mem_coalesce
  import cro_pkg::*;
#(
    parameter  int COALESCE_WAIT = 2,
    localparam int WID_W         = MEM_ID_W - 1,
    localparam int BEAT_ADDR_W   = MEM_ADDR_W - BEAT_BYTES_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic       [BEAT_ADDR_W-1:0] in_beat,
    input  data_t                        in_data,
    input  keep_t                        in_strb,
    input  logic       [      WID_W-1:0] in_wid,
    output logic                         in_new_burst,
    input  logic                         close_request,
    output logic                         open_valid,
    output logic                         w_push,
    output data_t                        w_push_data,
    output keep_t                        w_push_strb,
    output logic                         w_push_last,
    output logic                         aw_push,
    output mem_addr_t                    aw_push_addr,
    output mem_beats_t                   aw_push_beats,
    output logic       [      WID_W-1:0] aw_push_wid
);

  localparam int BLOCK_W = MEM_ADDR_W - $clog2(BLOCK_BYTES);
  localparam int INDEX_W = $clog2(BLOCK_BEATS);
  localparam int WAIT_W = $clog2(COALESCE_WAIT + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(BLOCK_BEATS - 1);

  logic [BLOCK_W-1:0] open_block;
  logic [INDEX_W-1:0] open_first;
  logic [INDEX_W-1:0] open_last;
  logic [WID_W-1:0] open_wid;
  data_t open_data;
  keep_t open_strb;
  logic [WAIT_W-1:0] idle;

  logic [BLOCK_W-1:0] in_block;
  logic [INDEX_W-1:0] in_index;
  logic same_block;
  logic merge;
  logic append;
  logic close_idle;
  logic close;
  data_t byte_mask;

  assign {in_block, in_index} = in_beat;
  assign same_block = open_valid && (in_block == open_block);

  // a beat on the open burst's last address merges by strobes, the next address appends
  assign merge = in_valid && same_block && (in_index == open_last);
  assign append = in_valid && same_block && (open_last != LAST_INDEX)
      && (in_index == open_last + 1'b1);
  assign in_new_burst = in_valid && !merge && !append;

  // an idle burst closes after the wait, a full one at once, and any burst when a read waits
  assign close_idle = open_valid && !in_valid
      && ((idle == COALESCE_WAIT[WAIT_W-1:0]) || (open_last == LAST_INDEX) || close_request);
  assign close = (in_new_burst && open_valid) || close_idle;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      byte_mask[8*i+:8] = {8{in_strb[i]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      idle       <= '0;
    end else begin
      if (in_new_burst) begin
        open_valid <= 1'b1;
      end else if (close_idle) begin
        open_valid <= 1'b0;
      end

      if (in_valid || !open_valid) begin
        idle <= '0;
      end else if (idle != COALESCE_WAIT[WAIT_W-1:0]) begin
        idle <= idle + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_new_burst) begin
      open_block <= in_block;
      open_first <= in_index;
      open_wid   <= in_wid;
    end
    if (in_new_burst || append) begin
      open_last <= in_index;
      open_data <= in_data;
      open_strb <= in_strb;
    end else if (merge) begin
      open_data <= (open_data & ~byte_mask) | (in_data & byte_mask);
      open_strb <= open_strb | in_strb;
    end
  end

  // the held beat leaves when it can no longer grow
  assign w_push        = append || close;
  assign w_push_data   = open_data;
  assign w_push_strb   = open_strb;
  assign w_push_last   = close;

  assign aw_push       = close;
  assign aw_push_addr  = {open_block, open_first, BEAT_BYTES_W'(0)};
  assign aw_push_beats = open_last - open_first;
  assign aw_push_wid   = open_wid;

endmodule
