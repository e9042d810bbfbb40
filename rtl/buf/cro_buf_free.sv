module cro_buf_free
  import cro_pkg::*;
  import cro_buf_pkg::*;
#(
    parameter int BLOCK_W = BLOCK_PTR_W,
    parameter int NODE_W  = NODE_PTR_W,
    parameter int ARRAY_W = SEG_PTR_W
) (
    input logic clk,
    input logic rst_n,
    input logic open,

    input  logic       [FREE_PORTS-1:0] free_valid,
    output logic       [FREE_PORTS-1:0] free_ready,
    input  free_kind_e [FREE_PORTS-1:0] free_kind,
    input  block_ptr_t [FREE_PORTS-1:0] free_ptr,

    output logic               block_valid,
    input  logic               block_ready,
    output logic [BLOCK_W-1:0] block_ptr,
    output logic               node_valid,
    input  logic               node_ready,
    output logic [ NODE_W-1:0] node_ptr,
    output logic               array_valid,
    input  logic               array_ready,
    output logic [ARRAY_W-1:0] array_ptr
);

  localparam int KINDS = 3;
  localparam int INDEX_W = $clog2(FREE_PORTS);

  typedef struct packed {
    free_kind_e kind;
    block_ptr_t ptr;
  } free_t;

  logic       [FREE_PORTS-1:0]                 in_valid;
  logic       [FREE_PORTS-1:0]                 in_ready;
  free_t      [FREE_PORTS-1:0]                 in_data;
  logic       [FREE_PORTS-1:0]                 out_valid;
  logic       [FREE_PORTS-1:0]                 out_ready;
  free_t      [FREE_PORTS-1:0]                 out_data;
  logic       [     KINDS-1:0][FREE_PORTS-1:0] request;
  logic       [     KINDS-1:0][FREE_PORTS-1:0] grant;
  logic       [     KINDS-1:0][   INDEX_W-1:0] grant_index;
  logic       [     KINDS-1:0]                 kind_ready;
  logic       [     KINDS-1:0]                 kind_fire;
  block_ptr_t [     KINDS-1:0]                 kind_ptr;

  // registered ready on every port
  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_port
    assign in_valid[p]     = free_valid[p] && open;
    assign in_data[p].kind = free_kind[p];
    assign in_data[p].ptr  = free_ptr[p];
    assign free_ready[p]   = in_ready[p] && open;

    cro_skid #(
        .WIDTH($bits(free_t))
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[p]),
        .in_ready (in_ready[p]),
        .in_data  (in_data[p]),
        .out_valid(out_valid[p]),
        .out_ready(out_ready[p]),
        .out_data (out_data[p])
    );
  end

  // one free a cycle into each stack
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    for (genvar p = 0; p < FREE_PORTS; p++) begin : g_request
      assign request[k][p] = out_valid[p] && (out_data[p].kind == free_kind_e'(k));
    end

    assign kind_fire[k] = (request[k] != '0) && kind_ready[k];
    assign kind_ptr[k]  = out_data[grant_index[k]].ptr;

    cro_arb_rr #(
        .N(FREE_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[k]),
        .advance    (kind_fire[k]),
        .grant      (grant[k]),
        .grant_index(grant_index[k])
    );
  end

  always_comb begin
    out_ready = '0;
    for (int k = 0; k < KINDS; k++) begin
      out_ready = out_ready | (kind_ready[k] ? grant[k] : '0);
    end
  end

  assign kind_ready = {array_ready, node_ready, block_ready};

  assign block_valid = request[FREE_BLOCK] != '0;
  assign block_ptr   = BLOCK_W'(kind_ptr[FREE_BLOCK]);
  assign node_valid  = request[FREE_NODE] != '0;
  assign node_ptr    = NODE_W'(kind_ptr[FREE_NODE]);
  assign array_valid = request[FREE_ARRAY] != '0;
  assign array_ptr   = ARRAY_W'(kind_ptr[FREE_ARRAY]);

endmodule
