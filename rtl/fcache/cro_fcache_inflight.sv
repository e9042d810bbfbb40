module cro_fcache_inflight
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // a line handed to cro_tcpst, and its write-back in the same order
    input  logic        push,
    input  fcache_set_t push_set,
    input  way_t        push_way,
    input  logic        pop,
    // lines of one set in use
    input  fcache_set_t busy_set,
    output way_mask_t   busy
);

  logic        [  INFLIGHT-1:0] used;
  fcache_set_t                  line_set[INFLIGHT];
  way_t                         line_way[INFLIGHT];
  logic        [INFLIGHT_W-1:0] head;
  logic        [INFLIGHT_W-1:0] tail;

  always_comb begin
    busy = '0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (used[i] && line_set[i] == busy_set) begin
        busy[line_way[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (push) begin
        used[tail] <= 1'b1;
        tail       <= tail + INFLIGHT_W'(1'b1);
      end
      if (pop) begin
        used[head] <= 1'b0;
        head       <= head + INFLIGHT_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      line_set[tail] <= push_set;
      line_way[tail] <= push_way;
    end
  end

endmodule
