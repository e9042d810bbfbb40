module cro_flow_arb
  import cro_pkg::*;
  import cro_flow_pkg::*;
#(
    parameter int SLOTS_IN = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     admit,
    input  logic                     advance,
    // re-presented and replayed requests
    input  logic                     again_valid,
    output logic                     again_ready,
    input  pipe_req_t                again_req,
    input  req_meta_t                again_meta,
    // port descriptors
    input  logic      [   PORTS-1:0] desc_valid,
    output logic      [   PORTS-1:0] desc_ready,
    input  desc_t     [   PORTS-1:0] desc,
    // request slots
    input  logic      [SLOTS_IN-1:0] ctl_valid,
    output logic      [SLOTS_IN-1:0] ctl_ready,
    input  ctl_req_t  [SLOTS_IN-1:0] ctl,
    input  desc_t                    frag_desc,
    input  slot_t                    frag_slot,
    // stage register
    output logic                     out_valid,
    output pipe_req_t                out_req,
    output req_meta_t                out_meta,
    output logic                     took_new
);

  localparam int SLOT_INDEX_W = $clog2(SLOTS_IN);

  // fixed source of each request slot
  localparam source_e SLOT_SOURCE[SLOTS_IN] = '{
      SOURCE_FRAG,
      SOURCE_DRAIN,
      SOURCE_DRAIN,
      SOURCE_AGE_PROBE,
      SOURCE_AGE_FLUSH,
      SOURCE_SEG_FLUSH
  };

  logic                         load;
  logic                         take_again;
  logic                         take_port;
  logic                         take_slot;
  logic      [       PORTS-1:0] port_request;
  logic      [       PORTS-1:0] port_grant;
  logic                         port_index;
  logic      [    SLOTS_IN-1:0] slot_request;
  logic      [    SLOTS_IN-1:0] slot_grant;
  logic      [SLOT_INDEX_W-1:0] slot_index;
  pipe_req_t                    next_req;
  ctl_req_t                     slot_ctl;

  assign load         = rst_n && (!out_valid || advance);
  assign port_request = desc_valid & {PORTS{admit}};
  assign slot_request = ctl_valid & {SLOTS_IN{admit}};

  // again, then ports, then slots
  assign take_again   = load && again_valid;
  assign take_port    = load && !again_valid && (port_request != '0);
  assign take_slot    = load && !again_valid && (port_request == '0) && (slot_request != '0);

  assign again_ready  = take_again;
  assign desc_ready   = take_port ? port_grant : '0;
  assign ctl_ready    = take_slot ? slot_grant : '0;
  assign took_new     = take_port || take_slot;

  cro_arb_rr #(
      .N(PORTS)
  ) u_port_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (port_request),
      .advance    (take_port),
      .grant      (port_grant),
      .grant_index(port_index)
  );

  cro_arb_rr #(
      .N(SLOTS_IN)
  ) u_slot_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_request),
      .advance    (take_slot),
      .grant      (slot_grant),
      .grant_index(slot_index)
  );

  always_comb begin
    slot_ctl        = ctl[slot_index];
    slot_ctl.source = SLOT_SOURCE[slot_index];
    if (take_again) begin
      next_req = again_req;
    end else if (take_port) begin
      next_req = build_req(
        port_index ? SOURCE_PORT1 : SOURCE_PORT0,
        port_index,
        desc[port_index].slot,
        desc[port_index],
        '0
      );
    end else begin
      // every slot request carries the fragment slot and descriptor, used by a fragment request only
      next_req = build_req(SLOT_SOURCE[slot_index], 1'b0, frag_slot, frag_desc, slot_ctl);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= take_again || take_port || take_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_req  <= next_req;
      out_meta <= take_again ? again_meta : '0;
    end
  end

endmodule
