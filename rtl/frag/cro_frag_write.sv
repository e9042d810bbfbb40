module cro_frag_write
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          discard,
    input  logic        [           15:0] first_byte,
    input  logic        [           16:0] end_byte,
    input  logic        [            7:0] header_bytes,
    input  frag_block_t [FRAG_BLOCKS-1:0] blocks,
    input  mem_addr_t                     base_block_pool,
    input  logic                          pay_valid,
    output logic                          pay_ready,
    input  data_t                         pay_data,
    input  logic                          pay_last,
    output logic                          wr_valid,
    input  logic                          wr_ready,
    output mem_addr_t                     wr_addr,
    output data_t                         wr_data,
    output keep_t                         wr_strb,
    output logic                          done
);

  logic busy;
  logic tail;
  logic drop;
  logic [7:0] virtual_beat;
  logic [7:0] lead;
  logic [5:0] shift;
  logic [7:0] first_out;
  logic [7:0] out_count;
  logic [5:0] first_low;
  logic [5:0] last_high;
  data_t previous;

  // output beat t takes bytes shift to shift + 63 of virtual beats lead + t + 1 and lead + t,
  // where virtual beat 0 is zero and beat n + 1 is stream beat n
  always_ff @(posedge clk) begin
    if (start) begin
      logic [8:0] position;
      position = 9'd64 + 9'(header_bytes) - 9'(first_byte[5:0]);
      lead <= 8'(position >> 6);
      shift <= position[5:0];
      first_out <= 8'(first_byte >> 6);
      out_count <= 8'(((end_byte - 17'd1) >> 6) - 17'(first_byte >> 6) + 17'd1);
      first_low <= first_byte[5:0];
      last_high <= 6'(end_byte - 17'd1);
      drop <= discard;
    end
  end

  logic [7:0] out_index;
  logic need_out;
  logic take;

  assign out_index = virtual_beat - lead;
  assign need_out = !drop && virtual_beat >= lead && out_index < out_count;
  assign pay_ready = busy && !tail && (!need_out || wr_ready);
  assign wr_valid = busy && need_out && (tail || pay_valid);
  assign take = pay_valid && pay_ready;

  always_comb begin
    logic [2*DATA_W-1:0] joined;
    logic [7:0] beat_number;
    logic [5:0] low;
    logic [5:0] high;
    block_ptr_t block;
    joined = {tail ? data_t'('0) : pay_data, previous};
    wr_data = DATA_W'(joined >> {shift, 3'b000});
    beat_number = first_out + out_index;
    block = blocks[FRAG_BLOCK_W'(beat_number>>2)].ptr;
    wr_addr = base_block_pool + {9'b0, block, 8'b0} + {32'b0, beat_number[1:0], 6'b0};
    low = out_index == '0 ? first_low : '0;
    high = out_index == out_count - 8'd1 ? last_high : 6'd63;
    for (int i = 0; i < KEEP_W; i++) begin
      wr_strb[i] = 6'(unsigned'(i)) >= low && 6'(unsigned'(i)) <= high;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tail <= 1'b0;
      done <= 1'b0;
      virtual_beat <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        tail <= 1'b0;
        virtual_beat <= '0;
      end else if (busy && !tail) begin
        if (take) begin
          virtual_beat <= virtual_beat + 8'd1;
          tail <= pay_last;
        end
      end else if (busy && tail) begin
        if (!need_out || wr_ready) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_block;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_block = ^{blocks[0].spare, blocks[0].valid};

  always_ff @(posedge clk) begin
    if (start) begin
      previous <= '0;
    end else if (take) begin
      previous <= pay_data;
    end
  end

endmodule
