module cro_seg_store_return
  import cro_pkg::*;
  import cro_seg_store_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  mem_addr_t                        base_block_pool,
    // block reads of the walk
    input  logic                             issue_valid,
    input  logic                             issue_ready,
    input  read_context_t                    issue_context,
    input  logic          [             1:0] issue_beat,
    output logic                             free,
    output logic          [STORE_READ_W-1:0] tag,
    // their returns
    input  logic                             rsp_valid,
    input  mem_tag_t                         rsp_tag,
    input  data_t                            rsp_data,
    input  logic                             rsp_last,
    // payload under each returned beat, read in the cycle of the return
    output logic                             active,
    output buffer_ptr_t                      read_base,
    output src_addr_t                        read_addr,
    input  data_t                            read_data,
    // overwrites, differences and finished reads of the next cycle
    output logic                             write_valid,
    output store_write_t                     write,
    output logic                             differ,
    output store_slot_t                      differ_slot,
    output logic                             done,
    output store_slot_t                      done_slot
);

  read_context_t                    reading      [STORE_READS];
  logic          [ STORE_READS-1:0] busy;
  logic          [             1:0] beat         [STORE_READS];
  logic                             stalled;
  logic          [STORE_READ_W-1:0] held;
  logic          [STORE_READ_W-1:0] index;
  read_context_t                    current;
  logic          [             1:0] current_beat;
  logic                             returned;
  logic                             overwrite;
  logic                             last;
  data_t                            buffered;

  // a read that waits for cro_mem keeps its context even when a lower one frees
  always_comb begin
    free = 1'b0;
    tag  = '0;
    for (int c = STORE_READS - 1; c >= 0; c--) begin
      if (!busy[c]) begin
        free = 1'b1;
        tag  = STORE_READ_W'(unsigned'(c));
      end
    end
    if (stalled) begin
      free = 1'b1;
      tag  = held;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= issue_valid && !issue_ready;
    end
    held <= tag;
  end

  // contexts
  assign index        = rsp_tag[STORE_READ_W-1:0];
  assign active       = rsp_valid && rsp_tag != TAG_NODE;
  assign current      = reading[index];
  assign current_beat = beat[index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (issue_valid && issue_ready) begin
        busy[tag] <= 1'b1;
      end
      if (active && rsp_last) begin
        busy[index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && issue_ready) begin
      reading[tag] <= issue_context;
      beat[tag]    <= issue_beat;
    end
    if (active) begin
      beat[index] <= beat[index] + 1'b1;
    end
  end

  // compare the returned beat with the payload, and write the payload back under last-wins
  assign read_base = current.base;
  assign read_addr = current.delta + src_addr_t'({current_beat, 6'b000000});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned <= 1'b0;
    end else begin
      returned <= active;
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      overwrite  <= current.overwrite;
      last       <= rsp_last;
      write.slot <= current.slot;
      write.addr <= block_addr(base_block_pool, current.block, current_beat);
      write.strb <= byte_mask(current.low, current.high, current_beat);
      buffered   <= rsp_data;
    end
  end

  always_comb begin
    differ = 1'b0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (write.strb[b] && read_data[8*b+:8] != buffered[8*b+:8]) begin
        differ = returned;
      end
    end
  end

  assign write.data  = read_data;
  assign write_valid = returned && overwrite;
  assign differ_slot = write.slot;
  assign done        = returned && last;
  assign done_slot   = write.slot;

endmodule
