module cro_parse_tcpopt
  import cro_pkg::*;
  import cro_parse_pkg::*;
(
    input  logic                       clk,
    input  opt_bytes_t                 in_opt,
    input  logic       [OPT_POS_W-1:0] in_len,
    output opt_res_t                   out_res
);

  localparam int SPLIT1 = 14;
  localparam int SPLIT2 = 27;

  typedef logic [OPT_BYTES-1:0][OPT_POS_W-1:0] next_t;

  // stage 1: successor of every byte position
  next_t o1_next;
  logic [OPT_BYTES-1:0] o1_bad;
  logic [OPT_BYTES-1:0] o1_ws;
  logic [OPT_BYTES-1:0] o1_ts;
  opt_bytes_t o1_opt;
  logic [OPT_POS_W-1:0] o1_len;

  always_ff @(posedge clk) begin
    logic [7:0] kind;
    logic [7:0] length;
    logic has_length;
    logic [8:0] reach;
    for (int p = 0; p < OPT_BYTES; p++) begin
      kind = in_opt[p];
      length = (p + 1 < OPT_BYTES) ? in_opt[(p+1)%OPT_BYTES] : 8'h00;
      has_length = OPT_POS_W'(unsigned'(p + 1)) < in_len;
      reach = 9'(unsigned'(p)) + 9'(length);
      if (kind == 8'd0) begin
        o1_next[p] <= OPT_NONE;
        o1_bad[p]  <= 1'b0;
      end else if (kind == 8'd1) begin
        o1_next[p] <= OPT_POS_W'(unsigned'(p + 1));
        o1_bad[p]  <= 1'b0;
      end else if (!has_length || length < 8'd2 || reach > 9'(in_len)) begin
        o1_next[p] <= OPT_NONE;
        o1_bad[p]  <= 1'b1;
      end else begin
        o1_next[p] <= OPT_POS_W'(reach);
        o1_bad[p]  <= 1'b0;
      end
      o1_ws[p] <= kind == 8'd3 && length == 8'd3;
      o1_ts[p] <= kind == 8'd8 && length == 8'd10;
    end
    o1_opt <= in_opt;
    o1_len <= in_len;
  end

  // stages 2 to 4: positions reached from the start of the list
  function automatic logic [OPT_BYTES-1:0] reach_range(
      input logic [OPT_BYTES-1:0] reached_in, input next_t next, input int low, input int high,
      input logic [OPT_POS_W-1:0] len);
    logic [OPT_BYTES-1:0] reached;
    reached = reached_in;
    for (int q = low; q < high; q++) begin
      logic hit;
      hit = (q == 0);
      for (int p = 0; p < q; p++) begin
        hit = hit || (reached[p] && next[p] == OPT_POS_W'(unsigned'(q)));
      end
      reached[q] = hit && OPT_POS_W'(unsigned'(q)) < len;
    end
    return reached;
  endfunction

  logic [OPT_BYTES-1:0] o2_reached;
  logic [OPT_BYTES-1:0] o3_reached;
  logic [OPT_BYTES-1:0] o4_reached;
  next_t o2_next;
  next_t o3_next;
  logic [OPT_BYTES-1:0] o2_bad;
  logic [OPT_BYTES-1:0] o3_bad;
  logic [OPT_BYTES-1:0] o4_bad;
  logic [OPT_BYTES-1:0] o2_ws;
  logic [OPT_BYTES-1:0] o3_ws;
  logic [OPT_BYTES-1:0] o4_ws;
  logic [OPT_BYTES-1:0] o2_ts;
  logic [OPT_BYTES-1:0] o3_ts;
  logic [OPT_BYTES-1:0] o4_ts;
  opt_bytes_t o2_opt;
  opt_bytes_t o3_opt;
  opt_bytes_t o4_opt;
  logic [OPT_POS_W-1:0] o2_len;
  logic [OPT_POS_W-1:0] o3_len;

  always_ff @(posedge clk) begin
    o2_reached <= reach_range('0, o1_next, 0, SPLIT1, o1_len);
    o2_next <= o1_next;
    o2_bad <= o1_bad;
    o2_ws <= o1_ws;
    o2_ts <= o1_ts;
    o2_opt <= o1_opt;
    o2_len <= o1_len;

    o3_reached <= reach_range(o2_reached, o2_next, SPLIT1, SPLIT2, o2_len);
    o3_next <= o2_next;
    o3_bad <= o2_bad;
    o3_ws <= o2_ws;
    o3_ts <= o2_ts;
    o3_opt <= o2_opt;
    o3_len <= o2_len;

    o4_reached <= reach_range(o3_reached, o3_next, SPLIT2, OPT_BYTES, o3_len);
    o4_bad <= o3_bad;
    o4_ws <= o3_ws;
    o4_ts <= o3_ts;
    o4_opt <= o3_opt;
  end

  // stage 5: malformed check and the last window scale and timestamp
  always_ff @(posedge clk) begin
    logic ws_found;
    logic ts_found;
    logic [7:0] ws_value;
    logic [31:0] ts_value;
    ws_found = 1'b0;
    ts_found = 1'b0;
    ws_value = '0;
    ts_value = '0;
    for (int p = 0; p < OPT_BYTES; p++) begin
      if (o4_reached[p] && o4_ws[p]) begin
        ws_found = 1'b1;
        ws_value = o4_opt[(p+2)%OPT_BYTES];
      end
      if (o4_reached[p] && o4_ts[p]) begin
        ts_found = 1'b1;
        ts_value = {
          o4_opt[(p+2)%OPT_BYTES],
          o4_opt[(p+3)%OPT_BYTES],
          o4_opt[(p+4)%OPT_BYTES],
          o4_opt[(p+5)%OPT_BYTES]
        };
      end
    end
    out_res.bad <= |(o4_reached & o4_bad);
    out_res.wscale_present <= ws_found;
    out_res.wscale <= ws_value > WSCALE_MAX[7:0] ? WSCALE_MAX[WSCALE_W-1:0] : WSCALE_W'(ws_value);
    out_res.ts_present <= ts_found;
    out_res.ts_value <= ts_value;
  end

endmodule
