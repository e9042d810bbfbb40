module cro_mem_rsp
  import cro_pkg::*;
#(
    localparam int CLIENT_W = $clog2(MEM_CLIENTS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic     [      PORTS-1:0]               beat_valid,
    input  logic     [      PORTS-1:0][CLIENT_W-1:0] beat_client,
    input  mem_tag_t [      PORTS-1:0]               beat_tag,
    input  data_t    [      PORTS-1:0]               beat_data,
    input  logic     [      PORTS-1:0]               beat_last,
    output logic     [      PORTS-1:0]               beat_taken,
    input  logic     [      PORTS-1:0]               ack_valid,
    input  logic     [      PORTS-1:0][CLIENT_W-1:0] ack_client,
    input  mem_tag_t [      PORTS-1:0]               ack_tag,
    output logic     [      PORTS-1:0]               ack_taken,
    output logic     [MEM_CLIENTS-1:0]               rd_valid,
    output data_t    [MEM_CLIENTS-1:0]               rd_data,
    output mem_tag_t [MEM_CLIENTS-1:0]               rd_tag,
    output logic     [MEM_CLIENTS-1:0]               rd_last,
    output logic     [MEM_CLIENTS-1:0]               wr_valid,
    output mem_tag_t [MEM_CLIENTS-1:0]               wr_tag
);

  logic [MEM_CLIENTS-1:0] owned;
  logic [MEM_CLIENTS-1:0] owner;
  logic [MEM_CLIENTS-1:0] rd_prefer;
  logic [MEM_CLIENTS-1:0] wr_prefer;
  logic [MEM_CLIENTS-1:0][PORTS-1:0] rd_want;
  logic [MEM_CLIENTS-1:0][PORTS-1:0] rd_take;
  logic [MEM_CLIENTS-1:0][PORTS-1:0] wr_want;
  logic [MEM_CLIENTS-1:0][PORTS-1:0] wr_take;

  // read beats: a port that starts a burst keeps its client until the last beat
  always_comb begin
    beat_taken = '0;
    for (int c = 0; c < MEM_CLIENTS; c++) begin
      for (int p = 0; p < PORTS; p++) begin
        rd_want[c][p] = beat_valid[p] && (beat_client[p] == c[CLIENT_W-1:0]);
      end
      if (owned[c]) begin
        rd_take[c][0] = rd_want[c][0] && !owner[c];
        rd_take[c][1] = rd_want[c][1] && owner[c];
      end else begin
        rd_take[c][0] = rd_want[c][0] && !(rd_want[c][1] && rd_prefer[c]);
        rd_take[c][1] = rd_want[c][1] && !(rd_want[c][0] && !rd_prefer[c]);
      end
      beat_taken  = beat_taken | rd_take[c];
      rd_valid[c] = rd_take[c] != '0;
      rd_data[c]  = rd_take[c][1] ? beat_data[1] : beat_data[0];
      rd_tag[c]   = rd_take[c][1] ? beat_tag[1] : beat_tag[0];
      rd_last[c]  = rd_take[c][1] ? beat_last[1] : beat_last[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned     <= '0;
      owner     <= '0;
      rd_prefer <= '0;
    end else begin
      for (int c = 0; c < MEM_CLIENTS; c++) begin
        if (rd_valid[c]) begin
          owned[c] <= !rd_last[c];
          owner[c] <= rd_take[c][1];
        end
        if (!owned[c] && (rd_want[c] == '1)) begin
          rd_prefer[c] <= !rd_prefer[c];
        end
      end
    end
  end

  // write completions, alternating when both ports name one client
  always_comb begin
    ack_taken = '0;
    for (int c = 0; c < MEM_CLIENTS; c++) begin
      for (int p = 0; p < PORTS; p++) begin
        wr_want[c][p] = ack_valid[p] && (ack_client[p] == c[CLIENT_W-1:0]);
      end
      wr_take[c][0] = wr_want[c][0] && !(wr_want[c][1] && wr_prefer[c]);
      wr_take[c][1] = wr_want[c][1] && !(wr_want[c][0] && !wr_prefer[c]);
      ack_taken = ack_taken | wr_take[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid  <= '0;
      wr_prefer <= '0;
    end else begin
      for (int c = 0; c < MEM_CLIENTS; c++) begin
        wr_valid[c] <= wr_take[c] != '0;
        if (wr_want[c] == '1) begin
          wr_prefer[c] <= !wr_prefer[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MEM_CLIENTS; c++) begin
      if (wr_take[c] != '0) begin
        wr_tag[c] <= wr_take[c][1] ? ack_tag[1] : ack_tag[0];
      end
    end
  end

endmodule
