module cro_flow_arb_used
  import cro_pkg::*;
  import cro_flow_pkg::*;
#(
    parameter int SLOTS_IN = REQUEST_SLOTS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     admit,
    input  logic                     advance,
    input  logic                     again_valid,
    output logic                     again_ready,
    input  pipe_req_t                again_req,
    input  req_meta_t                again_meta,
    input  logic      [   PORTS-1:0] desc_valid,
    output logic      [   PORTS-1:0] desc_ready,
    input  desc_t     [   PORTS-1:0] desc,
    input  logic      [SLOTS_IN-1:0] ctl_valid,
    output logic      [SLOTS_IN-1:0] ctl_ready,
    input  ctl_req_t  [SLOTS_IN-1:0] ctl,
    input  desc_t                    frag_desc,
    input  slot_t                    frag_slot,
    output logic                     out_valid,
    output source_e                  out_source,
    output logic                     out_port,
    output slot_t                    out_slot,
    output req_meta_t                out_meta,
    output logic                     took_new
);

  pipe_req_t arb_req;

  cro_flow_arb #(
      .SLOTS_IN(SLOTS_IN)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .admit      (admit),
      .advance    (advance),
      .again_valid(again_valid),
      .again_ready(again_ready),
      .again_req  (again_req),
      .again_meta (again_meta),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc       (desc),
      .ctl_valid  (ctl_valid),
      .ctl_ready  (ctl_ready),
      .ctl        (ctl),
      .frag_desc  (frag_desc),
      .frag_slot  (frag_slot),
      .out_valid  (out_valid),
      .out_req    (arb_req),
      .out_meta   (out_meta),
      .took_new   (took_new)
  );

  // a control request's slot is cleared, because the slot is read only for a port packet
  // (descriptor re-read, verdict) or a reassembled datagram (held descriptor). The fault writes
  // req.slot alone, so the other fields are left out to keep each partition small.
  assign out_port = arb_req.port;
  assign out_slot = (is_port(arb_req.source) || arb_req.source == SOURCE_FRAG) ? arb_req.slot : '0;

  // the source leaves a cycle late, because a port driven straight from its bits is a matched
  // net that the proof cuts, which parts the slot's mask from the request register
  always_ff @(posedge clk) begin
    out_source <= arb_req.source;
  end

endmodule
