module cro_flow_move_chk
  import cro_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         record_write,
    input logic         clear_write,
    input flow_key_t    move_key,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checks read the valid bit and the key
    input flow_record_t write_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         mover_freed,
    input logic         mover_written
);

  // A record that its rehome, its slot read again or its stash slot showed as deleted ends the
  // chain, so a chain never writes a deleted flow's record back as valid.
  a_move_writes_live_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_write |-> write_record.fields.valid && write_record.fields.key == move_key);

  a_clear_writes_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_write |-> !write_record.fields.valid);

  // the stash slot of the mover is freed only behind the write of its record
  a_mover_freed_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) mover_freed |-> $past(mover_written));

endmodule

bind cro_flow_move cro_flow_move_chk u_cro_flow_move_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .record_write (state == M_WRITE),
    .clear_write  (state == M_CLEAR),
    .move_key     (move_key),
    .write_record (wr_data),
    .mover_freed  (stash_free),
    .mover_written(state == M_WRITE && wr_ready && into == '0)
);
