module cro_frag_report
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input frag_state_e                             state,
    input logic                                    take_desc,
    input logic                                    sweeping,
    input logic                                    key_differs,
    input logic                                    overdue,
    input logic                                    malformed,
    input logic                                    tiny,
    input logic                                    oversize,
    input logic                                    overlap,
    input logic                                    bad_end,
    input logic                                    tag_rsp_valid,
    input logic                                    tag_rsp_found,
    input logic                                    grant_valid,
    input logic                                    grant_ok,
    input logic                                    sum_ok,
    input logic                                    offered,
    input logic               [              31:0] ident,
    input logic               [              31:0] datagram_ident,
    input logic               [EVENT_DETAIL_W-1:0] frag_detail,
          cro_event_if.source                      event_out,
          cro_stat_if.source                       stat
);

  logic                        event_next;
  event_e                      event_kind;
  seq_t                        event_seq;
  logic   [EVENT_DETAIL_W-1:0] event_detail;
  logic   [    FRAG_STATS-1:0] stat_next;

  always_comb begin
    event_next = 1'b0;
    event_kind = EVENT_FRAG_OVERLAP;
    event_seq = ident;
    event_detail = frag_detail;
    stat_next = '0;
    stat_next[FRAG_STAT_RECEIVED] = take_desc;

    if (state == S_VERIFY) begin
      if (!sweeping && key_differs) begin
        event_next = 1'b1;
        event_kind = EVENT_FRAG_TABLE_FULL;
        stat_next[FRAG_STAT_TABLE_FULL] = 1'b1;
      end
      if (sweeping && overdue) begin
        event_next = 1'b1;
        event_kind = EVENT_FRAG_TIMEOUT;
        event_seq = datagram_ident;
        event_detail = '0;
        stat_next[FRAG_STAT_TIMEOUT] = 1'b1;
      end
    end else if (state == S_JUDGE) begin
      if (malformed) begin
        stat_next[FRAG_STAT_MALFORMED] = 1'b1;
      end else if (tiny) begin
        event_next = 1'b1;
        event_kind = EVENT_FRAG_TINY;
        stat_next[FRAG_STAT_TINY] = 1'b1;
      end else if (oversize) begin
        event_next = 1'b1;
        event_kind = EVENT_FRAG_OVERSIZE;
        stat_next[FRAG_STAT_OVERSIZE] = 1'b1;
      end else if (overlap) begin
        event_next = 1'b1;
        stat_next[FRAG_STAT_OVERLAP] = 1'b1;
      end else if (bad_end) begin
        event_next = 1'b1;
        stat_next[FRAG_STAT_SECOND_LAST] = 1'b1;
      end
    end else if (state == S_INSERT) begin
      if (tag_rsp_valid && !tag_rsp_found) begin
        event_next = 1'b1;
        event_kind = EVENT_FRAG_TABLE_FULL;
        stat_next[FRAG_STAT_TABLE_FULL] = 1'b1;
      end
    end else if (state == S_GRANT || state == S_NODE_GRANT) begin
      stat_next[FRAG_STAT_POOL_EMPTY] = grant_valid && !grant_ok;
    end else if (state == S_SUM) begin
      stat_next[FRAG_STAT_CHECKSUM] = !sum_ok;
    end else if (state == S_OFFER) begin
      stat_next[FRAG_STAT_DATAGRAMS] = offered;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.valid <= 1'b0;
      stat.inc <= '0;
    end else begin
      event_out.valid <= event_next;
      stat.inc <= stat_next;
    end
  end

  always_ff @(posedge clk) begin
    event_out.event_data <= '{
        kind: event_kind,
        flow_id: '0,
        dir: 1'b0,
        seq: event_seq,
        detail: event_detail
    };
    for (int i = 0; i < FRAG_STATS; i++) begin
      stat.amount[i] <= 16'd1;
    end
  end

endmodule
