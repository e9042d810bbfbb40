module cro_seg_miss_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int LINES   = 32,
    parameter int FETCHES = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [FETCHES-1:0]                    idle,
    input logic [FETCHES-1:0]                    queued,
    input logic [FETCHES-1:0][$clog2(LINES)-1:0] slot_line,
    input logic [FETCHES-1:0][FETCHES-1:0]       ahead,
    input logic [FETCHES-1:0]                    want_write,
    input logic                                  direct_write,
    input logic                                  direct_held,
    input logic                                  writeback_claim,
    input logic                                  writeback_free,
    input logic                                  evicted_valid,
    input logic                                  evicted_direct
    /* verilator lint_on UNUSEDSIGNAL */
);

  // one slot past its queue per line, and a queued slot waits only for slots of its own line
  logic one_per_line;
  logic ahead_same_line;

  always_comb begin
    one_per_line    = 1'b1;
    ahead_same_line = 1'b1;
    for (int s = 0; s < FETCHES; s++) begin
      for (int t = 0; t < FETCHES; t++) begin
        if (s != t && !idle[s] && !idle[t] && !queued[s] && !queued[t] &&
            slot_line[s] == slot_line[t]) begin
          one_per_line = 1'b0;
        end
        if (queued[s] && ahead[s][t] && !idle[t] && slot_line[s] != slot_line[t]) begin
          ahead_same_line = 1'b0;
        end
      end
      if (queued[s] && ahead[s][s]) begin
        ahead_same_line = 1'b0;
      end
    end
  end

  a_one_slot_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) one_per_line);
  a_ahead_same_line :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_same_line);

  // the write-back buffer has one writer, and the pipe replaces a dirty line only while it is free
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct_write && want_write != '0));
  a_slot_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(want_write));
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_claim |-> writeback_free && !direct_held);
  a_direct_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      evicted_valid && evicted_direct |-> direct_held && !direct_write);

endmodule

bind cro_seg_miss cro_seg_miss_chk #(
    .LINES  (LINES),
    .FETCHES(FETCHES)
) u_cro_seg_miss_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .idle           (idle),
    .queued         (queued),
    .slot_line      (slot_line),
    .ahead          (ahead),
    .want_write     (want_write),
    .direct_write   (direct_write),
    .direct_held    (direct_held),
    .writeback_claim(writeback_claim),
    .writeback_free (writeback_free),
    .evicted_valid  (evicted_valid),
    .evicted_direct (evicted_direct)
);
