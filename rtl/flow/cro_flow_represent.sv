module cro_flow_represent
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      plain_allowed,
    input  logic                      replay_allowed,
    output logic                      reserve,
    // replays from the cache
    input  logic                      replay_valid,
    output logic                      replay_ready,
    // only the request's identity is used, its hashes are computed again
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_req_t                 replay_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lookup_e                   replay_status,
    // parked requests from the hazard table
    input  logic                      parked_replay_valid,
    output logic                      parked_replay_ready,
    input  logic      [   PARK_W-1:0] parked_replay_index,
    input  logic                      parked_plain_valid,
    output logic                      parked_plain_ready,
    input  logic      [   PARK_W-1:0] parked_plain_index,
    output logic                      token_read,
    output logic      [   PARK_W-1:0] token_read_index,
    input  token_t                    token_data,
    // descriptor re-reads
    output logic      [    PORTS-1:0] reread_valid,
    input  logic      [    PORTS-1:0] reread_ready,
    output slot_t     [    PORTS-1:0] reread_slot,
    input  logic      [    PORTS-1:0] reread_rsp_valid,
    input  desc_t     [    PORTS-1:0] reread_rsp_desc,
    input  desc_t     [FRAG_HELD-1:0] frag_desc,
    // to the arbiter
    output logic                      out_valid,
    input  logic                      out_ready,
    output pipe_req_t                 out_req,
    output req_meta_t                 out_meta
);

  localparam int WAIT_DEPTH = 4;

  logic               read_valid;
  logic               issue_from_read;
  logic               issue_from_replay;
  token_t             replay_token;
  token_t             issue_token;
  logic               issue_port;
  logic               issue_ok;
  logic               issue_fire;
  logic               read_load;
  logic               wait_ready;
  logic               head_valid;
  token_t             head;
  logic               head_port;
  logic   [PORTS-1:0] rsp_valid;
  desc_t  [PORTS-1:0] rsp_desc;
  logic               head_ready;

  // replay from the cache as a token
  always_comb begin
    replay_token             = '0;
    replay_token.meta.replay = 1'b1;
    replay_token.meta.status = replay_status;
    replay_token.source      = replay_req.source;
    replay_token.port        = replay_req.port;
    replay_token.slot        = replay_req.slot;
    replay_token.ctl         = replay_req.ctl;
    replay_token.ctl.key     = replay_req.key;
  end

  // token ram read: parked replays, then plain parked requests within the miss credit
  assign read_load = !read_valid || issue_from_read;
  assign parked_replay_ready = rst_n && read_load && parked_replay_valid;
  assign parked_plain_ready = rst_n && read_load && !parked_replay_valid && parked_plain_valid &&
      plain_allowed;
  assign token_read = parked_replay_ready || parked_plain_ready;
  assign token_read_index = parked_replay_ready ? parked_replay_index : parked_plain_index;
  assign reserve = parked_plain_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (read_load) begin
      read_valid <= token_read;
    end
  end

  // issue: a port request re-reads its descriptor
  assign issue_token = read_valid ? token_data : replay_token;
  assign issue_port = is_port(issue_token.source);
  assign issue_ok = wait_ready && (!issue_port || reread_ready[issue_token.port]);
  assign issue_from_read = read_valid && issue_ok;
  assign issue_from_replay = !read_valid && replay_valid && replay_allowed && issue_ok;
  assign issue_fire = issue_from_read || issue_from_replay;
  assign replay_ready = rst_n && issue_from_replay;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign reread_valid[p] = rst_n && (read_valid || (replay_valid && replay_allowed)) &&
        wait_ready && issue_port &&
        (issue_token.port == 1'(unsigned'(p)));
    assign reread_slot[p] = issue_token.slot;

    // at most one answer per waiting request, so the answer fifo never fills
    // slang lint_off unused-but-set-variable
    /* verilator lint_off UNUSEDSIGNAL */
    logic                            rsp_in_ready;
    logic [$clog2(WAIT_DEPTH+1)-1:0] rsp_count;
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-but-set-variable

    cro_fifo #(
        .WIDTH(DESC_W),
        .DEPTH(WAIT_DEPTH)
    ) u_rsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (reread_rsp_valid[p]),
        .in_ready (rsp_in_ready),
        .in_data  (reread_rsp_desc[p]),
        .out_valid(rsp_valid[p]),
        .out_ready(head_ready && head_port && (head.port == 1'(unsigned'(p)))),
        .out_data (rsp_desc[p]),
        .count    (rsp_count)
    );
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WAIT_DEPTH+1)-1:0] wait_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(WAIT_DEPTH)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_fire),
      .in_ready (wait_ready),
      .in_data  (issue_token),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (wait_count)
  );

  // output once the descriptor is back
  assign head_port = is_port(head.source);
  assign out_valid = head_valid && (!head_port || rsp_valid[head.port]);
  assign head_ready = out_valid && out_ready;
  assign out_req = build_req(
      head.source,
      head.port,
      head.slot,
      head.source == SOURCE_FRAG ? frag_desc[head.slot[FRAG_HELD_W-1:0]] : rsp_desc[head.port],
      head.ctl
  );
  assign out_meta = head.meta;

endmodule
