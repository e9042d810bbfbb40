module cro_fcache_inflight
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // a line between its data read and its write-back
    input  logic        push,
    input  fcache_set_t push_set,
    input  way_t        push_way,
    // write-backs may come in any order, so each names its line
    input  logic        pop,
    input  fcache_set_t pop_set,
    input  way_t        pop_way,
    input  fcache_set_t busy_set,
    output way_mask_t   busy
);

  logic        [  INFLIGHT-1:0] used;
  fcache_set_t                  line_set[INFLIGHT];
  way_t                         line_way[INFLIGHT];
  logic        [INFLIGHT_W-1:0] free_index;
  logic        [  INFLIGHT-1:0] pop_match;

  always_comb begin
    busy = '0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (used[i] && line_set[i] == busy_set) begin
        busy[line_way[i]] = 1'b1;
      end
    end
  end

  // first free entry, and the entry of the written-back line
  always_comb begin
    free_index = '0;
    for (int i = INFLIGHT - 1; i >= 0; i--) begin
      if (!used[i]) begin
        free_index = INFLIGHT_W'(unsigned'(i));
      end
    end
    for (int i = 0; i < INFLIGHT; i++) begin
      pop_match[i] = pop && used[i] && line_set[i] == pop_set && line_way[i] == pop_way;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      used <= used & ~pop_match;
      if (push) begin
        used[free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      line_set[free_index] <= push_set;
      line_way[free_index] <= push_way;
    end
  end

endmodule
