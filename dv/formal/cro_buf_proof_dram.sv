module cro_buf_proof_dram #(
    parameter  int READS   = 8,
    localparam int LEVEL_W = $clog2(READS + 1)
) (
    input logic clk,
    input logic live,
    input logic rd_valid,
    input logic rd_ready,
    input logic rsp_valid,
    input logic rsp_last,
    input logic wr_rsp_valid
);

  logic [LEVEL_W-1:0] level = '0;

  // reads in flight, each answered by one beat
  always_ff @(posedge clk) begin
    if (!live) begin
      level <= '0;
    end else begin
      level <= level + LEVEL_W'(rd_valid && rd_ready) - LEVEL_W'(rsp_valid);
    end
  end

  m_rsp :
  assume property (@(posedge clk) !live || !rsp_valid || (level != '0 && rsp_last));
  m_wr_rsp :
  assume property (@(posedge clk) !wr_rsp_valid);

endmodule
