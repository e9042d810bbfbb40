module cro_parse_key
  import cro_pkg::*;
(
    input  logic                clk,
    input  logic                in_is_ipv6,
    input  logic        [127:0] in_src_addr,
    input  logic        [127:0] in_dst_addr,
    input  logic        [ 15:0] in_src_port,
    input  logic        [ 15:0] in_dst_port,
    input  digest_key_t         digest_key,
    output flow_key_t           out_key,
    output logic                out_dir
);

  localparam int HALF = DIGEST_IN_W / 2;

  // stage 1: endpoint order
  logic k1_is_ipv6;
  logic k1_dir;
  logic [127:0] k1_addr_a;
  logic [127:0] k1_addr_b;
  logic [15:0] k1_port_a;
  logic [15:0] k1_port_b;

  always_ff @(posedge clk) begin
    logic swap;
    swap = {in_src_addr, in_src_port} > {in_dst_addr, in_dst_port};
    k1_is_ipv6 <= in_is_ipv6;
    k1_dir <= swap;
    k1_addr_a <= swap ? in_dst_addr : in_src_addr;
    k1_addr_b <= swap ? in_src_addr : in_dst_addr;
    k1_port_a <= swap ? in_dst_port : in_src_port;
    k1_port_b <= swap ? in_src_port : in_dst_port;
  end

  // stage 2: toeplitz halves over address a and address b
  logic k2_is_ipv6;
  logic k2_dir;
  logic [63:0] k2_v4_pair;
  logic [15:0] k2_port_a;
  logic [15:0] k2_port_b;
  logic [1:0][127:0] k2_part;

  always_ff @(posedge clk) begin
    logic [DIGEST_IN_W-1:0] data;
    logic [127:0] part;
    data = {k1_addr_a, k1_addr_b};
    for (int h = 0; h < 2; h++) begin
      part = '0;
      for (int i = h * HALF; i < (h + 1) * HALF; i++) begin
        if (data[DIGEST_IN_W-1-i]) begin
          part = part ^ digest_key[DIGEST_KEY_W-1-i-:128];
        end
      end
      k2_part[h] <= part;
    end
    k2_is_ipv6 <= k1_is_ipv6;
    k2_dir <= k1_dir;
    k2_v4_pair <= {k1_addr_a[31:0], k1_addr_b[31:0]};
    k2_port_a <= k1_port_a;
    k2_port_b <= k1_port_b;
  end

  // stage 3: key, then two alignment stages
  flow_key_t k3_key;
  logic k3_dir;
  flow_key_t k4_key;
  logic k4_dir;

  always_ff @(posedge clk) begin
    k3_key.is_ipv6 <= k2_is_ipv6;
    k3_key.addr_pair <= k2_is_ipv6 ? k2_part[0] ^ k2_part[1] : {64'b0, k2_v4_pair};
    k3_key.port_a <= k2_port_a;
    k3_key.port_b <= k2_port_b;
    k3_dir <= k2_dir;
    k4_key <= k3_key;
    k4_dir <= k3_dir;
    out_key <= k4_key;
    out_dir <= k4_dir;
  end

endmodule
