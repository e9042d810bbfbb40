module cro_axi_flat
  import cro_pkg::*;
(
    input  logic                                   ports_on,
           cro_axi_if.subordinate                  axi,
    output logic                  [  MEM_ID_W-1:0] awid,
    output logic                  [MEM_ADDR_W-1:0] awaddr,
    output logic                  [           7:0] awlen,
    output logic                  [           2:0] awsize,
    output logic                  [           1:0] awburst,
    output logic                                   awvalid,
    input  logic                                   awready,
    output logic                  [    DATA_W-1:0] wdata,
    output logic                  [    KEEP_W-1:0] wstrb,
    output logic                                   wlast,
    output logic                                   wvalid,
    input  logic                                   wready,
    input  logic                  [  MEM_ID_W-1:0] bid,
    input  logic                  [           1:0] bresp,
    input  logic                                   bvalid,
    output logic                                   bready,
    output logic                  [  MEM_ID_W-1:0] arid,
    output logic                  [MEM_ADDR_W-1:0] araddr,
    output logic                  [           7:0] arlen,
    output logic                  [           2:0] arsize,
    output logic                  [           1:0] arburst,
    output logic                                   arvalid,
    input  logic                                   arready,
    input  logic                  [  MEM_ID_W-1:0] rid,
    input  logic                  [    DATA_W-1:0] rdata,
    input  logic                  [           1:0] rresp,
    input  logic                                   rlast,
    input  logic                                   rvalid,
    output logic                                   rready
);

  // write address and data
  assign awid        = axi.awid;
  assign awaddr      = axi.awaddr;
  assign awlen       = axi.awlen;
  assign awsize      = axi.awsize;
  assign awburst     = axi.awburst;
  assign awvalid     = axi.awvalid && ports_on;
  assign axi.awready = awready && ports_on;
  assign wdata       = axi.wdata;
  assign wstrb       = axi.wstrb;
  assign wlast       = axi.wlast;
  assign wvalid      = axi.wvalid && ports_on;
  assign axi.wready  = wready && ports_on;

  // write response
  assign axi.bid     = bid;
  assign axi.bresp   = bresp;
  assign axi.bvalid  = bvalid && ports_on;
  assign bready      = axi.bready && ports_on;

  // read address and data
  assign arid        = axi.arid;
  assign araddr      = axi.araddr;
  assign arlen       = axi.arlen;
  assign arsize      = axi.arsize;
  assign arburst     = axi.arburst;
  assign arvalid     = axi.arvalid && ports_on;
  assign axi.arready = arready && ports_on;
  assign axi.rid     = rid;
  assign axi.rdata   = rdata;
  assign axi.rresp   = rresp;
  assign axi.rlast   = rlast;
  assign axi.rvalid  = rvalid && ports_on;
  assign rready      = axi.rready && ports_on;

endmodule
