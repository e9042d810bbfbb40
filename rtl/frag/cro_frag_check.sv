module cro_frag_check
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                          clk,
    input  frame_len_t                    payload_len,
    input  logic                          more,
    input  logic        [           12:0] offset_units,
    input  logic        [            3:0] data_offset,
    input  logic        [          255:0] addresses,
    input  logic                          end_known,
    input  frame_len_t                    total,
    input  frame_len_t                    max_end,
    input  logic        [     UNIT_W-1:0] unit_count,
    input  logic        [            7:0] hdr_len,
    input  logic        [           15:0] l4_sum,
    input  logic        [      UNITS-1:0] coverage,
    input  logic        [      UNITS-1:0] mask,
    input  frag_block_t [FRAG_BLOCKS-1:0] blocks,
    output logic        [           15:0] start_bytes,
    output logic        [           16:0] end_bytes,
    output logic        [     UNIT_W+1:0] start_units,
    output logic        [     UNIT_W+1:0] end_units,
    output logic        [     UNIT_W-1:0] length_units,
    output logic        [            5:0] first_block,
    output logic        [            5:0] last_block,
    output logic                          malformed,
    output logic                          tiny,
    output logic                          oversize,
    output logic                          overlap,
    output logic                          bad_end,
    output logic        [            5:0] need_blocks,
    output logic        [     UNIT_W-1:0] units_after,
    output frame_len_t                    total_after,
    output logic                          end_after,
    output logic                          complete,
    output logic        [            5:0] block_count,
    output logic        [            1:0] leaf_count,
    output frame_len_t                    stream_bytes,
    output logic        [           15:0] check_sum
);

  localparam logic [5:0] LEAF_FULL = 6'(unsigned'(LEAF_ENTRIES));
  localparam logic [16:0] BYTES_MAX = 17'(unsigned'(DATAGRAM_BYTES));
  localparam logic [15:0] TCP_MIN = 16'(unsigned'(TCP_MIN_BYTES));

  // fragment geometry
  assign start_bytes = {offset_units, 3'b000};
  assign end_bytes = 17'(start_bytes) + 17'(payload_len);
  assign start_units = offset_units;
  assign end_units = (UNIT_W + 2)'((end_bytes + 17'd7) >> 3);
  assign length_units = UNIT_W'((15'(payload_len) + 15'd7) >> 3);
  assign first_block = 6'(start_bytes >> 8);
  assign last_block = 6'((end_bytes - 17'd1) >> 8);

  // pseudo-header address sum, settled a few cycles after the key is taken
  logic [7:0][17:0] addr_quarter;
  logic [1:0][19:0] addr_half;
  logic [15:0] addr_sum;

  always_ff @(posedge clk) begin
    logic [20:0] joined;
    for (int q = 0; q < 8; q++) begin
      addr_quarter[q] <= 18'(addresses[32*q+:16]) + 18'(addresses[32*q+16+:16]);
    end
    for (int h = 0; h < 2; h++) begin
      addr_half[h] <= 20'(addr_quarter[4*h]) + 20'(addr_quarter[4*h+1])
          + 20'(addr_quarter[4*h+2]) + 20'(addr_quarter[4*h+3]);
    end
    joined = 21'(addr_half[0]) + 21'(addr_half[1]);
    addr_sum <= add16(joined[15:0], 16'(joined[20:16]));
  end

  // checks
  logic [15:0] length;

  always_comb begin
    length = 16'(payload_len);
    malformed = length == '0 || (more && length[2:0] != '0);
    tiny = start_units == '0 && (length < TCP_MIN || data_offset == '0
        || length < 16'({data_offset, 2'b00}));
    oversize = end_bytes > BYTES_MAX;
    overlap = |(coverage & mask);
    bad_end = (!more && end_known)
        || (end_known && end_bytes > 17'(total))
        || (!more && end_bytes < 17'(max_end));
    need_blocks = '0;
    for (int b = 0; b < FRAG_BLOCKS; b++) begin
      if (6'(unsigned'(b)) >= first_block && 6'(unsigned'(b)) <= last_block
          && !blocks[b].valid) begin
        need_blocks = need_blocks + 6'd1;
      end
    end
  end

  // completion
  always_comb begin
    units_after = unit_count + length_units;
    total_after = more ? total : frame_len_t'(end_bytes);
    end_after = end_known || !more;
    complete = end_after && units_after == UNIT_W'((15'(total_after) + 15'd7) >> 3);
    block_count = 6'((15'(total) + 15'd255) >> 8);
    leaf_count = block_count > LEAF_FULL ? 2'd2 : 2'd1;
    stream_bytes = total - frame_len_t'(hdr_len);
    check_sum = add16(add16(l4_sum, addr_sum), add16(16'd6, 16'(total)));
  end

endmodule
