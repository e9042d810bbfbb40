module cro_emit_slot
  import cro_pkg::*;
  import cro_emit_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input mem_addr_t base_context,

    input  logic         cmd_valid,
    output logic         cmd_space,
    input  logic         cmd_write,
    input  dir_key_t     cmd_write_key,
    input  data_t        cmd_write_data,
    input  logic         cmd_read,
    input  dir_key_t     cmd_read_key,
    input  cache_index_t cmd_read_index,

    cro_mem_rd_if.client mem_rd,
    cro_mem_wr_if.client mem_wr,

    output logic         fill_valid,
    output cache_index_t fill_index,
    output data_t        fill_data
);

  localparam int DEPTH = 4;
  localparam int SLOT_SHIFT = $clog2(BEAT_BYTES);

  typedef struct packed {
    logic         write;
    dir_key_t     write_key;
    data_t        write_data;
    logic         read;
    dir_key_t     read_key;
    cache_index_t read_index;
  } cmd_t;

  function automatic mem_addr_t slot_address(mem_addr_t base, dir_key_t key);
    return base + (mem_addr_t'(key) << SLOT_SHIFT);
  endfunction

  cmd_t head;
  logic head_valid;
  logic head_pop;
  logic in_ready;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic write_done;
  logic read_done;
  logic write_over;
  logic read_over;

  cro_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_valid),
      .in_ready(in_ready),
      .in_data({cmd_write, cmd_write_key, cmd_write_data, cmd_read, cmd_read_key, cmd_read_index}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(count)
  );

  // room for the command in flight and one more
  assign cmd_space = rst_n && (count < ($clog2(DEPTH + 1))'(unsigned'(DEPTH - 1)));

  // the victim and the new slot differ, so a command's write and read go out together, and a
  // command leaves only when both are accepted, so no read passes an older write-back
  assign mem_wr.req_valid = rst_n && head_valid && head.write && !write_done;
  assign mem_wr.req_addr = slot_address(base_context, head.write_key);
  assign mem_wr.req_data = head.write_data;
  assign mem_wr.req_strb = '1;
  assign mem_wr.req_ack = 1'b0;
  assign mem_wr.req_tag = '0;

  assign mem_rd.req_valid = rst_n && head_valid && head.read && !read_done;
  assign mem_rd.req_addr = slot_address(base_context, head.read_key);
  assign mem_rd.req_beats = '0;
  assign mem_rd.req_tag = mem_tag_t'(head.read_index);

  assign write_over = !head.write || write_done || mem_wr.req_ready;
  assign read_over = !head.read || read_done || mem_rd.req_ready;
  assign head_pop = head_valid && write_over && read_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_done <= 1'b0;
      read_done  <= 1'b0;
    end else if (head_pop) begin
      write_done <= 1'b0;
      read_done  <= 1'b0;
    end else begin
      if (mem_wr.req_valid && mem_wr.req_ready) begin
        write_done <= 1'b1;
      end
      if (mem_rd.req_valid && mem_rd.req_ready) begin
        read_done <= 1'b1;
      end
    end
  end

  // fills
  assign fill_valid = mem_rd.rsp_valid;
  assign fill_index = cache_index_t'(mem_rd.rsp_tag);
  assign fill_data  = mem_rd.rsp_data;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // single-beat reads and fire-and-forget writes
  logic unused;
  assign unused = in_ready ^ mem_rd.rsp_last ^ mem_wr.rsp_valid ^ (^mem_wr.rsp_tag);
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
