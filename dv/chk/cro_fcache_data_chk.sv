module cro_fcache_data_chk
  import cro_pkg::*;
  import cro_fcache_pkg::*;
#(
    localparam int BANKS   = 2 * FCACHE_WAYS,
    localparam int COUNT_W = $clog2(WRITE_QUEUE + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [BANKS-1:0][COUNT_W-1:0] count
);

  // the writes in flight when admission stops fit in every queue
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) count[b] <= COUNT_W'(WRITE_QUEUE));
  end

endmodule

bind cro_fcache_data cro_fcache_data_chk u_cro_fcache_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      g_bank[7].count,
      g_bank[6].count,
      g_bank[5].count,
      g_bank[4].count,
      g_bank[3].count,
      g_bank[2].count,
      g_bank[1].count,
      g_bank[0].count
    })
);
