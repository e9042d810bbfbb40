module cro_frag_hash
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  frag_key_t   in_key,
    input  digest_key_t digest_key,
    output logic        out_valid,
    output tag_hash_t   out_hash
);

  localparam int PARTS = 4;
  localparam int PART_BITS = (FRAG_KEY_W + PARTS - 1) / PARTS;

  typedef logic [FRAG_HASH_W-1:0] frag_hash_t;

  // input bit i counts from the key msb and selects key window 383-i down to 320-i
  function automatic frag_hash_t toeplitz_part(digest_key_t hash_key, frag_key_t data,
                                               int part_index);
    frag_hash_t result;
    result = '0;
    for (int i = 0; i < FRAG_KEY_W; i++) begin
      if ((i / PART_BITS) == part_index && data[FRAG_KEY_W-1-i]) begin
        result = result ^ hash_key[DIGEST_KEY_W-1-i-:FRAG_HASH_W];
      end
    end
    return result;
  endfunction

  if (TAG_ROWS != 2 ** TAG_ROW_W) begin : g_rows
    $error("tag rows are taken from the top hash bits, %0d is not a power of two", TAG_ROWS);
  end

  frag_hash_t part[PARTS];
  frag_hash_t sum;
  logic part_valid;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      part[p] <= toeplitz_part(digest_key, in_key, p);
    end
  end

  always_comb begin
    sum = '0;
    for (int p = 0; p < PARTS; p++) begin
      sum = sum ^ part[p];
    end
  end

  always_ff @(posedge clk) begin
    out_hash.row_a <= sum[63-:TAG_ROW_W];
    out_hash.row_b <= sum[47-:TAG_ROW_W];
    out_hash.sig   <= sum[TAG_SIG_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      part_valid <= in_valid;
      out_valid  <= part_valid;
    end
  end

endmodule
