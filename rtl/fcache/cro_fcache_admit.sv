module cro_fcache_admit
  import cro_pkg::*;
  import cro_fcache_pkg::*;
#(
    parameter int SPACE_W = 5
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ready,
    input  logic                      pressure,
    input  logic        [     WB_W:0] wb_free,
    input  logic                      wb_offering,
    input  logic        [SPACE_W-1:0] dispatch_space,
    // operations in the stages behind, of which kind, set and replay are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      a_valid,
    input  op_t                       a_op,
    input  logic                      t_valid,
    input  op_t                       t_op,
    input  logic                      c_valid,
    input  op_t                       c_op,
    input  logic                      d_valid,
    input  op_t                       d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      e_valid,
    // rehomes from the table engine
    input  logic                      rehome_valid,
    output logic                      rehome_ready,
    input  flow_key_t                 rehome_key,
    input  home_t                     rehome_from,
    input  home_t                     rehome_to,
    input  fcache_set_t               rehome_set,
    // installs from the miss entries
    input  logic                      install_valid,
    input  logic        [ MISS_W-1:0] install_index,
    input  flow_key_t                 info_key,
    input  fcache_set_t               info_set,
    input  home_t                     info_home,
    output logic                      take_maint,
    // evictions of deleted stash records
    input  logic                      drop_valid,
    input  fcache_set_t               drop_set,
    input  way_t                      drop_way,
    input  logic                      dropping_any,
    output logic                      take_drop,
    // lookups from cro_flow
    input  logic                      lookup_valid,
    input  pipe_req_t                 lookup_req,
    input  logic                      lookup_replay,
    input  lookup_e                   lookup_status,
    output logic                      take_lookup,
    // the admitted operation
    output logic                      admit,
    output op_t                       op_in,
    output pipe_req_t                 req_in,
    output logic        [   PIPE_W:0] misses_in_pipe
);

  logic        [PIPE_W:0] ops_in_pipe;
  logic        [PIPE_W:0] lookups_to_tcpst;
  logic                   common_ok;
  logic                   take_rehome;
  logic                   rehome_held;
  flow_key_t              rehome_key_q;
  home_t                  rehome_from_q;
  home_t                  rehome_to_q;
  fcache_set_t            rehome_set_q;

  // An operation reads the tags a cycle after admission, when the update of any operation that
  // left the decision stage before that cycle is written. Only the stages A to D can hold an
  // update of the set that the read would miss.
  function automatic logic same_set(fcache_set_t set, logic av, fcache_set_t as, logic tv,
                                    fcache_set_t ts, logic cv, fcache_set_t cs, logic dv,
                                    fcache_set_t ds);
    return (av && as == set) || (tv && ts == set) || (cv && cs == set) || (dv && ds == set);
  endfunction

  // admission: rehome, then drop, then install, then lookups
  assign ops_in_pipe = (PIPE_W + 1)'(a_valid) + (PIPE_W + 1)'(t_valid) +
      (PIPE_W + 1)'(c_valid) + (PIPE_W + 1)'(d_valid);
  assign lookups_to_tcpst = (PIPE_W + 1)'(a_valid && a_op.kind == OP_LOOKUP) +
      (PIPE_W + 1)'(t_valid && t_op.kind == OP_LOOKUP) +
      (PIPE_W + 1)'(c_valid && c_op.kind == OP_LOOKUP) +
      (PIPE_W + 1)'(d_valid && d_op.kind == OP_LOOKUP) + (PIPE_W + 1)'(e_valid);
  assign misses_in_pipe = (PIPE_W + 1)'(a_valid && a_op.kind == OP_LOOKUP && !a_op.replay) +
      (PIPE_W + 1)'(t_valid && t_op.kind == OP_LOOKUP && !t_op.replay) +
      (PIPE_W + 1)'(c_valid && c_op.kind == OP_LOOKUP && !c_op.replay) +
      (PIPE_W + 1)'(d_valid && d_op.kind == OP_LOOKUP && !d_op.replay);
  assign common_ok = rst_n && ready && !pressure && (wb_free > ops_in_pipe + (WB_W + 1)'(1'b1));

  assign take_rehome = common_ok && rehome_held && !wb_offering && !same_set(
      rehome_set_q, a_valid, a_op.set, t_valid, t_op.set, c_valid, c_op.set, d_valid, d_op.set
  );
  assign take_drop = common_ok && !take_rehome && drop_valid && !same_set(
      drop_set, a_valid, a_op.set, t_valid, t_op.set, c_valid, c_op.set, d_valid, d_op.set
  );
  assign take_maint = common_ok && !take_rehome && !take_drop && install_valid && !same_set(
      info_set, a_valid, a_op.set, t_valid, t_op.set, c_valid, c_op.set, d_valid, d_op.set
  );
  // Lookups wait while a line waits to be dropped, because its entry in the list of lines in use
  // is only freed when the drop is admitted.
  assign take_lookup = common_ok && !take_rehome && !take_drop && !take_maint && !dropping_any &&
      lookup_valid &&
      ({1'b0, lookups_to_tcpst} + 1'b1 < dispatch_space) && !same_set(
      lookup_req.set, a_valid, a_op.set, t_valid, t_op.set, c_valid, c_op.set, d_valid, d_op.set
  );
  assign admit = take_rehome || take_drop || take_maint || take_lookup;

  always_comb begin
    op_in  = '0;
    req_in = lookup_req;
    if (take_rehome) begin
      op_in.kind      = OP_REHOME;
      op_in.set       = rehome_set_q;
      op_in.key       = rehome_key_q;
      op_in.home_from = rehome_from_q;
      op_in.home_to   = rehome_to_q;
    end else if (take_drop) begin
      op_in.kind = OP_DROP;
      op_in.set  = drop_set;
      op_in.way  = drop_way;
    end else if (take_maint) begin
      op_in.kind    = OP_INSTALL;
      op_in.set     = info_set;
      op_in.key     = info_key;
      op_in.entry   = install_index;
      op_in.home_to = info_home;
    end else begin
      op_in.kind    = OP_LOOKUP;
      op_in.set     = lookup_req.set;
      op_in.key     = lookup_req.key;
      op_in.bucket1 = lookup_req.bucket1;
      op_in.bucket2 = lookup_req.bucket2;
      op_in.replay  = lookup_replay;
      op_in.status  = lookup_status;
      op_in.counted = lookup_req.source inside {SOURCE_PORT0, SOURCE_PORT1, SOURCE_FRAG};
    end
  end

  // one rehome held at a time
  assign rehome_ready = rst_n && !rehome_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rehome_held <= 1'b0;
    end else if (rehome_valid && rehome_ready) begin
      rehome_held <= 1'b1;
    end else if (take_rehome) begin
      rehome_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rehome_valid && rehome_ready) begin
      rehome_key_q  <= rehome_key;
      rehome_from_q <= rehome_from;
      rehome_to_q   <= rehome_to;
      rehome_set_q  <= rehome_set;
    end
  end

endmodule
