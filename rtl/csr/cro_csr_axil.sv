module cro_csr_axil
  import cro_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic                    s_csr_awvalid,
    output logic                    s_csr_awready,
    input  logic [  CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input  logic                    s_csr_wvalid,
    output logic                    s_csr_wready,
    output logic [             1:0] s_csr_bresp,
    output logic                    s_csr_bvalid,
    input  logic                    s_csr_bready,
    input  logic [  CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic                    s_csr_arvalid,
    output logic                    s_csr_arready,
    output logic [  CSR_DATA_W-1:0] s_csr_rdata,
    output logic [             1:0] s_csr_rresp,
    output logic                    s_csr_rvalid,
    input  logic                    s_csr_rready,
    output logic                    write_en,
    output logic [  CSR_ADDR_W-1:0] write_addr,
    output logic [  CSR_DATA_W-1:0] write_data,
    output logic [CSR_DATA_W/8-1:0] write_strb,
    input  logic                    write_error,
    output logic                    read_en,
    output logic [  CSR_ADDR_W-1:0] read_addr,
    input  logic                    read_done,
    input  logic [  CSR_DATA_W-1:0] read_data,
    input  logic                    read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held;
  logic w_held;
  logic b_valid;
  logic ar_held;
  logic read_busy;
  logic r_valid;

  // one write and one read at a time
  assign s_csr_awready = rst_n && !aw_held;
  assign s_csr_wready  = rst_n && !w_held;
  assign s_csr_arready = rst_n && !ar_held;
  assign s_csr_bvalid  = rst_n && b_valid;
  assign s_csr_rvalid  = rst_n && r_valid;

  // write channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (s_csr_awvalid && s_csr_awready) begin
        aw_held <= 1'b1;
      end
      if (s_csr_wvalid && s_csr_wready) begin
        w_held <= 1'b1;
      end
      if (write_en) begin
        b_valid <= 1'b1;
      end
      if (s_csr_bvalid && s_csr_bready) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        b_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_csr_awvalid && s_csr_awready) begin
      write_addr <= s_csr_awaddr;
    end
    if (s_csr_wvalid && s_csr_wready) begin
      write_data <= s_csr_wdata;
      write_strb <= s_csr_wstrb;
    end
    if (write_en) begin
      s_csr_bresp <= write_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign write_en = aw_held && w_held && !b_valid;

  // read channel, held back one cycle behind a write so the write lands first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held   <= 1'b0;
      read_busy <= 1'b0;
      r_valid   <= 1'b0;
    end else begin
      if (s_csr_arvalid && s_csr_arready) begin
        ar_held <= 1'b1;
      end
      if (read_en) begin
        read_busy <= 1'b1;
      end
      if (read_done) begin
        read_busy <= 1'b0;
        r_valid   <= 1'b1;
      end
      if (s_csr_rvalid && s_csr_rready) begin
        ar_held <= 1'b0;
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_csr_arvalid && s_csr_arready) begin
      read_addr <= s_csr_araddr;
    end
    if (read_done) begin
      s_csr_rdata <= read_error ? '0 : read_data;
      s_csr_rresp <= read_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign read_en = ar_held && !read_busy && !r_valid && !write_en;

endmodule
