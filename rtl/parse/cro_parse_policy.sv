module cro_parse_policy
  import cro_pkg::*;
(
    input  logic                               clk,
    input  logic                               in_is_ipv6,
    input  logic          [             127:0] in_dst_addr,
    input  policy_entry_t [POLICY_ENTRIES-1:0] table_in,
    input  policy_e                            default_policy,
    output policy_e                            out_policy
);

  typedef struct packed {
    logic       match;
    logic [7:0] length;
    policy_e    policy;
  } candidate_t;

  function automatic candidate_t better(input candidate_t low, input candidate_t high);
    if (high.match && (!low.match || high.length > low.length)) begin
      return high;
    end
    return low;
  endfunction

  // stage 1: match of every entry
  candidate_t [POLICY_ENTRIES-1:0] p1_cand;
  policy_e p1_default;

  always_ff @(posedge clk) begin
    logic [127:0] mask;
    logic length_ok;
    for (int e = 0; e < POLICY_ENTRIES; e++) begin
      if (in_is_ipv6) begin
        mask = ~({128{1'b1}} >> table_in[e].prefix_len);
        length_ok = table_in[e].prefix_len <= 8'd128;
      end else begin
        mask = {96'b0, ~(32'hFFFF_FFFF >> table_in[e].prefix_len)};
        length_ok = table_in[e].prefix_len <= 8'd32;
      end
      p1_cand[e].match <= table_in[e].valid && table_in[e].is_ipv6 == in_is_ipv6 && length_ok
          && ((in_dst_addr ^ table_in[e].prefix) & mask) == '0;
      p1_cand[e].length <= table_in[e].prefix_len;
      p1_cand[e].policy <= table_in[e].policy;
    end
    p1_default <= default_policy;
  end

  // stages 2 and 3: longest prefix, lower index on a tie
  candidate_t [3:0] p2_cand;
  policy_e p2_default;
  logic p3_match;
  policy_e p3_policy;
  policy_e p3_default;
  policy_e p4_policy;

  always_ff @(posedge clk) begin
    // slang lint_off unused-but-set-variable
    /* verilator lint_off UNUSEDSIGNAL */
    // the winning length is not needed once the winner is known
    candidate_t winner;
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-but-set-variable
    for (int g = 0; g < 4; g++) begin
      p2_cand[g] <=
          better(better(p1_cand[4*g], p1_cand[4*g+1]), better(p1_cand[4*g+2], p1_cand[4*g+3]));
    end
    p2_default <= p1_default;
    winner = better(better(p2_cand[0], p2_cand[1]), better(p2_cand[2], p2_cand[3]));
    p3_match   <= winner.match;
    p3_policy  <= winner.policy;
    p3_default <= p2_default;
    p4_policy  <= p3_match ? p3_policy : p3_default;
    out_policy <= p4_policy;
  end

endmodule
