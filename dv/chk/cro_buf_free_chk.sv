module cro_buf_free_chk
  import cro_pkg::*;
  import cro_buf_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        open,
    input logic       [FREE_PORTS-1:0] free_valid,
    input logic       [FREE_PORTS-1:0] free_ready,
    input free_kind_e [FREE_PORTS-1:0] free_kind,
    input block_ptr_t [FREE_PORTS-1:0] free_ptr,
    input logic                        block_valid,
    input logic                        block_ready,
    input logic                        node_valid,
    input logic                        node_ready,
    input logic                        array_valid,
    input logic                        array_ready
);

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_port
    // nothing is accepted before the pool is opened
    a_ready_closed :
    assert property (@(posedge clk) !rst_n || !open |-> !free_ready[p]);

    // sources hold a free until it is taken, and name a known kind
    m_free_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[p] && !free_ready[p] |=> free_valid[p] && $stable(
        free_kind[p]
    ) && $stable(
        free_ptr[p]
    ));
    m_free_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[p] |-> free_kind[p] inside {FREE_BLOCK, FREE_NODE, FREE_ARRAY});
  end

  // stacks take frees only once the pool is opened
  a_block_open :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block_ready |-> open);
  a_node_open :
  assert property (@(posedge clk) disable iff (!rst_n) node_valid && node_ready |-> open);
  a_array_open :
  assert property (@(posedge clk) disable iff (!rst_n) array_valid && array_ready |-> open);

endmodule

bind cro_buf_free cro_buf_free_chk u_cro_buf_free_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .open       (open),
    .free_valid (free_valid),
    .free_ready (free_ready),
    .free_kind  (free_kind),
    .free_ptr   (free_ptr),
    .block_valid(block_valid),
    .block_ready(block_ready),
    .node_valid (node_valid),
    .node_ready (node_ready),
    .array_valid(array_valid),
    .array_ready(array_ready)
);
