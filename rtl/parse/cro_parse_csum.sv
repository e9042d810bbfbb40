module cro_parse_csum #(
    parameter int BYTES = 256
) (
    input  logic                  clk,
    input  logic [BYTES-1:0][7:0] in_bytes,
    input  logic [BYTES-1:0]      in_en,
    output logic [     15:0]      out_sum
);

  localparam int WORDS = (BYTES + 1) / 2;
  localparam int G1 = (WORDS + 3) / 4;
  localparam int G2 = (G1 + 3) / 4;
  localparam int G3 = (G2 + 3) / 4;

  logic [G1-1:0][17:0] s1;
  logic [G2-1:0][19:0] s2;
  logic [G3-1:0][21:0] s3;

  function automatic logic [7:0] byte_at(input logic [BYTES-1:0][7:0] data,
                                         input logic [BYTES-1:0] en, input int index);
    if (index < BYTES) begin
      return en[index] ? data[index] : 8'h00;
    end
    return 8'h00;
  endfunction

  // four words per group, two add levels per stage
  always_ff @(posedge clk) begin
    logic [17:0] group;
    for (int g = 0; g < G1; g++) begin
      group = '0;
      for (int k = 0; k < 4; k++) begin
        if (4 * g + k < WORDS) begin
          group = group + 18'({byte_at(in_bytes, in_en, 2 * (4 * g + k)),
                               byte_at(in_bytes, in_en, 2 * (4 * g + k) + 1)});
        end
      end
      s1[g] <= group;
    end
  end

  always_ff @(posedge clk) begin
    logic [19:0] group;
    for (int g = 0; g < G2; g++) begin
      group = '0;
      for (int k = 0; k < 4; k++) begin
        if (4 * g + k < G1) begin
          group = group + 20'(s1[4*g+k]);
        end
      end
      s2[g] <= group;
    end
  end

  always_ff @(posedge clk) begin
    logic [21:0] group;
    for (int g = 0; g < G3; g++) begin
      group = '0;
      for (int k = 0; k < 4; k++) begin
        if (4 * g + k < G2) begin
          group = group + 22'(s2[4*g+k]);
        end
      end
      s3[g] <= group;
    end
  end

  // last add and the end-around fold
  always_ff @(posedge clk) begin
    logic [23:0] total;
    total = '0;
    for (int g = 0; g < G3; g++) begin
      total = total + 24'(s3[g]);
    end
    out_sum <= cro_parse_pkg::fold32(32'(total));
  end

endmodule
