module cro_mem_pwt
  import cro_pkg::*;
#(
    parameter  int ACK_ENTRIES      = 16,
    parameter  int WRITES_IN_FLIGHT = 128,
    localparam int WID_W            = MEM_ID_W - 1,
    localparam int CLIENT_W         = $clog2(MEM_CLIENTS),
    localparam int ACK_COUNT_W      = $clog2(ACK_ENTRIES + 1),
    localparam int BURST_W          = $clog2(WRITES_IN_FLIGHT + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       open,
    input  logic     [      WID_W-1:0] open_wid,
    input  logic                       done,
    input  logic     [      WID_W-1:0] done_wid,
    output logic     [ (1<<WID_W)-1:0] pending,
    output logic     [    BURST_W-1:0] in_flight,
    input  logic                       ack_alloc,
    input  logic                       ack_new_burst,
    input  logic     [      WID_W-1:0] ack_wid,
    input  logic     [   CLIENT_W-1:0] ack_alloc_client,
    input  mem_tag_t                   ack_alloc_tag,
    output logic     [ACK_COUNT_W-1:0] ack_free,
    output logic                       ack_valid,
    output logic     [   CLIENT_W-1:0] ack_client,
    output mem_tag_t                   ack_tag,
    input  logic                       ack_taken
);

  localparam int WIDS = 1 << WID_W;
  localparam int ENTRY_INDEX_W = (ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1;

  logic [WIDS-1:0][BURST_W-1:0] bursts;
  logic [BURST_W-1:0] ack_ahead;

  logic [ACK_ENTRIES-1:0] entry_valid;
  logic [ACK_ENTRIES-1:0][BURST_W-1:0] entry_ahead;
  logic [ACK_ENTRIES-1:0][WID_W-1:0] entry_wid;
  logic [ACK_ENTRIES-1:0][CLIENT_W-1:0] entry_client;
  mem_tag_t [ACK_ENTRIES-1:0] entry_tag;
  logic [ENTRY_INDEX_W-1:0] free_index;
  logic [ENTRY_INDEX_W-1:0] fired_index;
  logic [ACK_ENTRIES-1:0] fired;
  logic [ACK_COUNT_W-1:0] used;

  // outstanding bursts per write id, from opening in the coalescer to the b response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts <= '0;
    end else begin
      for (int i = 0; i < WIDS; i++) begin
        bursts[i] <= bursts[i] + BURST_W'(open && (open_wid == i[WID_W-1:0]))
            - BURST_W'(done && (done_wid == i[WID_W-1:0]));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WIDS; i++) begin
      pending[i] = bursts[i] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + BURST_W'(open) - BURST_W'(done);
    end
  end

  // acknowledged beats wait for every burst of their id opened up to their own
  assign ack_ahead = bursts[ack_wid] + BURST_W'(ack_new_burst)
      - BURST_W'(done && (done_wid == ack_wid));

  always_comb begin
    free_index  = '0;
    fired_index = '0;
    for (int i = ACK_ENTRIES - 1; i >= 0; i--) begin
      fired[i] = entry_valid[i] && (entry_ahead[i] == '0);
      if (!entry_valid[i]) begin
        free_index = i[ENTRY_INDEX_W-1:0];
      end
      if (fired[i]) begin
        fired_index = i[ENTRY_INDEX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      used        <= '0;
    end else begin
      for (int i = 0; i < ACK_ENTRIES; i++) begin
        if (ack_alloc && (free_index == i[ENTRY_INDEX_W-1:0])) begin
          entry_valid[i] <= 1'b1;
        end else if (ack_valid && ack_taken && (fired_index == i[ENTRY_INDEX_W-1:0])) begin
          entry_valid[i] <= 1'b0;
        end
      end
      used <= used + ACK_COUNT_W'(ack_alloc) - ACK_COUNT_W'(ack_valid && ack_taken);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ACK_ENTRIES; i++) begin
      if (ack_alloc && (free_index == i[ENTRY_INDEX_W-1:0])) begin
        entry_ahead[i]  <= ack_ahead;
        entry_wid[i]    <= ack_wid;
        entry_client[i] <= ack_alloc_client;
        entry_tag[i]    <= ack_alloc_tag;
      end else if (done && entry_valid[i] && (entry_wid[i] == done_wid)
          && (entry_ahead[i] != '0)) begin
        entry_ahead[i] <= entry_ahead[i] - 1'b1;
      end
    end
  end

  // completions out, lowest entry first
  assign ack_valid  = fired != '0;
  assign ack_client = entry_client[fired_index];
  assign ack_tag    = entry_tag[fired_index];
  assign ack_free   = ACK_ENTRIES[ACK_COUNT_W-1:0] - used;

endmodule
