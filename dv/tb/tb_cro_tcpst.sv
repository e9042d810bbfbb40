module tb_cro_tcpst (
    input  logic                clk,
    input  logic                rst_n,
    input  cro_pkg::cfg_t       cfg,
    input  logic                in_valid,
    input  cro_pkg::tcpst_in_t  in_data,
    output logic                out_valid,
    output cro_pkg::tcpst_out_t out_data
);

  cro_tcpst_if tcpst_port ();

  assign tcpst_port.in_valid = in_valid;
  assign tcpst_port.in_data  = in_data;
  assign out_valid           = tcpst_port.out_valid;
  assign out_data            = tcpst_port.out_data;

  cro_tcpst u_tcpst (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .port (tcpst_port.tcpst)
  );

endmodule
