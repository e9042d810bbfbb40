module cro_flow_table_chk
  import cro_pkg::*;
#(
    parameter int CLAIM_LIMIT = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic claim_valid,
    input bucket_t claim_bucket,
    input logic [cro_flow_pkg::LOCKS-1:0] lock_valid,
    input bucket_t [cro_flow_pkg::LOCKS-1:0] lock_bucket,
    input logic fill_valid,
    input logic resolve_restart,
    input logic [STASH_W:0] stash_used,
    input logic stash_refused,
    input logic move_start,
    input logic [cro_flow_pkg::CHAIN_W-1:0] move_depth,
    input logic move_done,
    input logic move_placed,
    input logic cooling,
    input logic rehome_ack_cached
);

  localparam int COUNT_W = $clog2(CLAIM_LIMIT + 1);

  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  logic [COUNT_W-1:0] claim_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !claim_valid) begin
      claim_age <= '0;
    end else if (claim_age != COUNT_W'(CLAIM_LIMIT)) begin
      claim_age <= claim_age + COUNT_W'(1);
    end
  end

  // a claim ends once the created record's write is issued
  a_claim_released :
  assert property (@(posedge clk) disable iff (!rst_n) claim_age != COUNT_W'(CLAIM_LIMIT));

  // a bucket is never claimed and locked at once
  for (genvar i = 0; i < cro_flow_pkg::LOCKS; i++) begin : g_lock
    a_claim_not_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        claim_valid && lock_valid[i] |-> claim_bucket != lock_bucket[i]);
  end

  a_fill_quiet_reset :
  assert property (@(posedge clk) history == 2'b11 && !rst_n |=> !fill_valid);

  // stash use
  c_stash_empty :
  cover property (@(posedge clk) disable iff (!rst_n) stash_used == '0);
  c_stash_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) stash_used != '0);
  c_stash_full_refused :
  cover property (@(posedge clk) disable iff (!rst_n) stash_refused);

  // displacement chains, one move per step
  c_chain_1 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 0);
  c_chain_2 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 1);
  c_chain_3 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 2);
  c_chain_4 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 3);
  c_chain_5 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 4);
  c_chain_6 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 5);
  c_chain_7 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 6);
  c_chain_8 :
  cover property (@(posedge clk) disable iff (!rst_n) move_start && move_depth == 7);
  c_victim_cached :
  cover property (@(posedge clk) disable iff (!rst_n) rehome_ack_cached);
  c_chain_cut_short :
  cover property (@(posedge clk) disable iff (!rst_n) move_done && !move_placed);
  c_attempt_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cooling));

  // a claim or lock on a bucket being read sends the lookup back to be read again
  c_lookup_stale :
  cover property (@(posedge clk) disable iff (!rst_n) resolve_restart);

endmodule

bind cro_flow_table cro_flow_table_chk u_cro_flow_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .claim_valid (claim_valid),
    .claim_bucket(claim_bucket),
    .lock_valid  (lock_valid),
    .lock_bucket (lock_bucket),
    .fill_valid  (fill_valid),
    .resolve_restart(resolve_restart),
    .stash_used(stash_used),
    .stash_refused(resolve_state == R_DECIDE && !slot_stale && !slot_found && !search_hit &&
                   slot_create && alloc_ok && !free1_any && !free2_any && !stash_free_found),
    .move_start(u_disp.moves_start),
    .move_depth(u_disp.depth),
    .move_done(u_disp.moves_done),
    .move_placed(u_disp.moves_placed),
    .cooling(u_disp.cool != '0),
    .rehome_ack_cached(table_port.rehome_ack_valid && table_port.rehome_ack_cached)
);
