module cro_flow_hash
  import cro_pkg::*;
(
    input  logic        clk,
    input  logic        advance,
    // only the three hash keys and the table size are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  flow_key_t   key,
    output bucket_t     bucket1,
    output bucket_t     bucket2,
    output fcache_set_t set
);

  localparam int PARTS = 4;
  localparam int PART_BITS = (FLOW_KEY_W + PARTS - 1) / PARTS;

  // input bit i counts from the key msb and selects key window 191-i down to 160-i
  function automatic hash_t toeplitz_part(hash_key_t hash_key, flow_key_t data, int part);
    hash_t result;
    result = '0;
    for (int i = 0; i < FLOW_KEY_W; i++) begin
      if ((i / PART_BITS) == part && data[FLOW_KEY_W-1-i]) begin
        result = result ^ hash_key[HASH_KEY_W-1-i-:HASH_W];
      end
    end
    return result;
  endfunction

  hash_t part1[PARTS];
  hash_t part2[PARTS];
  hash_t part_index[PARTS];
  hash_t sum1;
  hash_t sum2;
  hash_t sum_index;
  bucket_t mask;
  bucket_t first;
  bucket_t second;

  // partial sums
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int p = 0; p < PARTS; p++) begin
        part1[p]      <= toeplitz_part(cfg.hash_key1, key, p);
        part2[p]      <= toeplitz_part(cfg.hash_key2, key, p);
        part_index[p] <= toeplitz_part(cfg.hash_key_index, key, p);
      end
    end
  end

  // fold, mask, separate the buckets
  always_comb begin
    sum1      = '0;
    sum2      = '0;
    sum_index = '0;
    for (int p = 0; p < PARTS; p++) begin
      sum1      = sum1 ^ part1[p];
      sum2      = sum2 ^ part2[p];
      sum_index = sum_index ^ part_index[p];
    end
    mask   = ~({BUCKET_W{1'b1}} << cfg.bucket_log2);
    first  = bucket_t'(sum1) & mask;
    second = bucket_t'(sum2) & mask;
    if (second == first) begin
      second = first ^ bucket_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      bucket1 <= first;
      bucket2 <= second;
      set     <= fcache_set_t'(sum_index);
    end
  end

endmodule
