module cro_seg_miss_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int FETCHES = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk,
    input logic               rst_n,
    input logic [FETCHES-1:0] want_write,
    input logic               direct_write,
    input logic               direct_held,
    input logic               writeback_claim,
    input logic               writeback_free,
    input logic               evicted_valid,
    input logic               evicted_direct
    /* verilator lint_on UNUSEDSIGNAL */
);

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
    .FETCHES(FETCHES)
) u_cro_seg_miss_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .want_write     (want_write),
    .direct_write   (direct_write),
    .direct_held    (direct_held),
    .writeback_claim(writeback_claim),
    .writeback_free (writeback_free),
    .evicted_valid  (evicted_valid),
    .evicted_direct (evicted_direct)
);
