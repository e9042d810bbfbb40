package cro_seg_store_pkg;
  import cro_pkg::*;

  // payload buffer of one port, in beats
  localparam int STORE_BUFFER_BEATS = 256;
  localparam int BUFFER_PTR_W = $clog2(STORE_BUFFER_BEATS);
  localparam int PACKET_BEATS_W = 8;

  typedef logic [BUFFER_PTR_W-1:0] buffer_ptr_t;
  typedef logic [PACKET_BEATS_W-1:0] packet_beats_t;

  // byte address inside a packet's payload, negative where a realigned beat starts before it
  localparam int SRC_ADDR_W = 17;

  typedef logic signed [SRC_ADDR_W-1:0] src_addr_t;

  // plans between head read and report, and block reads of overlap walks in flight
  localparam int STORE_SLOTS = 4;
  localparam int STORE_SLOT_W = $clog2(STORE_SLOTS);
  localparam int STORE_READS = 4;
  localparam int STORE_READ_W = $clog2(STORE_READS);
  localparam int STORE_WRITES = 32;

  typedef logic [STORE_SLOT_W-1:0] store_slot_t;

  // read tags: node reads of the walk and copies, chain reads of a datagram, or a block read
  // context
  localparam logic [MEM_TAG_W-1:0] TAG_NODE = 8'h80;
  localparam logic [MEM_TAG_W-1:0] TAG_GRAM = 8'h40;

  localparam int NODE_BITS = NODE_WORDS * NODE_WORD_W;

  typedef logic [NODE_BITS-1:0] node_data_t;

  // one write beat on its way to cro_mem
  typedef struct packed {
    store_slot_t slot;
    mem_addr_t   addr;
    keep_t       strb;
    data_t       data;
  } store_write_t;

  localparam int STORE_WRITE_W = $bits(store_write_t);

  // a block read of an overlap walk
  typedef struct packed {
    store_slot_t slot;
    logic        overwrite;
    block_ptr_t  block;
    logic [8:0]  low;
    logic [8:0]  high;
    src_addr_t   delta;
    buffer_ptr_t base;
  } read_context_t;

  // addresses and masks
  function automatic data_t strb_bits(keep_t strb);
    data_t bits;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      bits[8*b+:8] = {8{strb[b]}};
    end
    return bits;
  endfunction

  function automatic keep_t word_strb(logic [2:0] word);
    return keep_t'(8'hFF) << {word, 3'b000};
  endfunction

  function automatic data_t word_data(logic [NODE_WORD_W-1:0] value, logic [2:0] word);
    return data_t'(value) << {word, 6'b000000};
  endfunction

  function automatic mem_addr_t node_addr(mem_addr_t base, node_ptr_t node, logic [1:0] part);
    return base + mem_addr_t'({node, part, 6'b000000});
  endfunction

  function automatic mem_addr_t block_addr(mem_addr_t base, block_ptr_t block, logic [1:0] part);
    return base + mem_addr_t'({block, part, 6'b000000});
  endfunction

  // bytes lo to hi - 1 of a block that fall in beat part
  function automatic keep_t byte_mask(logic [8:0] low, logic [8:0] high, logic [1:0] part);
    keep_t mask;
    logic [8:0] at;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      at      = 9'({part, 6'(b)});
      mask[b] = at >= low && at < high;
    end
    return mask;
  endfunction

endpackage
