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
    input logic fill_valid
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

endmodule

bind cro_flow_table cro_flow_table_chk u_cro_flow_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .claim_valid (claim_valid),
    .claim_bucket(claim_bucket),
    .lock_valid  (lock_valid),
    .lock_bucket (lock_bucket),
    .fill_valid  (fill_valid)
);
