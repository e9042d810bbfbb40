module cro_free_stack_chk
  import cro_pkg::*;
#(
    parameter int PTR_W     = 22,
    parameter int INDEX_W   = PTR_W,
    parameter int READS_MAX = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [                PTR_W:0] cfg_count,
    input logic                                 init,
    input logic                                 alloc_valid,
    input logic                                 alloc_ready,
    input logic       [              PTR_W-1:0] alloc_ptr,
    input logic                                 free_valid,
    input logic                                 free_ready,
    input logic       [              PTR_W-1:0] free_ptr,
    input logic       [                PTR_W:0] free_count,
    input logic                                 empty,
    input logic       [                PTR_W:0] count_q,
    input logic       [$clog2(READS_MAX+1)-1:0] reads_out,
    input logic                                 rd_req_valid,
    input logic                                 rd_req_ready,
    input mem_addr_t                            rd_req_addr,
    input mem_beats_t                           rd_req_beats,
    input mem_tag_t                             rd_req_tag,
    input logic                                 wr_req_valid,
    input logic                                 wr_req_ready,
    input mem_addr_t                            wr_req_addr,
    input data_t                                wr_req_data
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  logic alloc_fire;
  logic free_fire;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign free_fire  = free_valid && free_ready;

  // no transfer in reset or init
  a_free_ready_reset :
  assert property (@(posedge clk) !rst_n || init |-> !free_ready);
  a_alloc_valid_reset :
  assert property (@(posedge clk) (history[1] && !rst_n && $past(!rst_n)) || init |-> !alloc_valid);

  // allocation only from a non-empty pool, indices in range
  a_no_alloc_empty :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !empty);
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (free_count == '0));
  a_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> (PTR_W + 1)'(alloc_ptr[INDEX_W-1:0]) < count_q);
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_fire |-> (PTR_W + 1)'(free_ptr[INDEX_W-1:0]) < count_q);

  // free count follows the handshakes
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= count_q);
  a_count_init :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      init
  ) |-> free_count == $past(
      cfg_count
  ) && count_q == $past(
      cfg_count
  ));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      init
  ) |-> free_count == $past(
      free_count
  ) + (PTR_W + 1)'($past(
      free_fire
  )) - (PTR_W + 1)'($past(
      alloc_fire
  )));

  // handshake stability
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> init || (alloc_valid && $stable(
      alloc_ptr
  )));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_beats
  ) && $stable(
      rd_req_tag
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_data
  ));

  // dram stack rows are single aligned beats
  a_rd_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_beats == '0 && rd_req_addr[5:0] == '0);
  a_wr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> wr_req_addr[5:0] == '0);

  // a spill never starts while a refill read can still return
  a_spill_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(wr_req_valid) |-> reads_out == '0);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= $bits(reads_out)'(READS_MAX));

endmodule

// a stack of flow ids holds {generation, handle}, and only the handle is below the count
bind cro_free_stack cro_free_stack_chk #(
    .PTR_W(PTR_W),
    .INDEX_W(PTR_W == cro_pkg::FLOW_ID_W ? cro_pkg::HANDLE_W : PTR_W),
    .READS_MAX(READS_MAX)
) u_cro_free_stack_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_count   (cfg_count),
    .init        (init),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .alloc_ptr   (alloc_ptr),
    .free_valid  (free_valid),
    .free_ready  (free_ready),
    .free_ptr    (free_ptr),
    .free_count  (free_count),
    .empty       (empty),
    .count_q     (count_q),
    .reads_out   (reads_out),
    .rd_req_valid(mem_rd.req_valid),
    .rd_req_ready(mem_rd.req_ready),
    .rd_req_addr (mem_rd.req_addr),
    .rd_req_beats(mem_rd.req_beats),
    .rd_req_tag  (mem_rd.req_tag),
    .wr_req_valid(mem_wr.req_valid),
    .wr_req_ready(mem_wr.req_ready),
    .wr_req_addr (mem_wr.req_addr),
    .wr_req_data (mem_wr.req_data)
);
