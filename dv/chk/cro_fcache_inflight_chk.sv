module cro_fcache_inflight_chk
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input fcache_set_t                  push_set,
    input way_t                         push_way,
    input logic                         pop,
    input logic        [  INFLIGHT-1:0] used,
    input logic        [  INFLIGHT-1:0] dropping,
    input fcache_set_t                  line_set[INFLIGHT],
    input way_t                         line_way[INFLIGHT],
    input logic        [  INFLIGHT-1:0] pop_match
);

  logic present;

  always_comb begin
    present = 1'b0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (used[i] && !dropping[i] && line_set[i] == push_set && line_way[i] == push_way) begin
        present = 1'b1;
      end
    end
  end

  // one request per line between the data read and the write-back
  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !present);

  // a write-back always names a line in flight, and the table never overflows
  a_pop_used :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $onehot(pop_match));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(&used));

endmodule

bind cro_fcache_inflight cro_fcache_inflight_chk u_cro_fcache_inflight_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .push_set(push_set),
    .push_way(push_way),
    .pop     (pop),
    .used    (used),
    .dropping(dropping),
    .line_set(line_set),
    .line_way (line_way),
    .pop_match(pop_match)
);
