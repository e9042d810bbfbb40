module cro_csr_chk
  import cro_pkg::*;
  import cro_csr_pkg::*;
#(
    parameter  int EVENT_SOURCES = 8,
    localparam int LOST_W        = $clog2(EVENT_SOURCES + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [       CSR_ADDR_W-1:0] s_csr_awaddr,
    input logic                         s_csr_awvalid,
    input logic                         s_csr_awready,
    input logic [       CSR_DATA_W-1:0] s_csr_wdata,
    input logic [     CSR_DATA_W/8-1:0] s_csr_wstrb,
    input logic                         s_csr_wvalid,
    input logic                         s_csr_wready,
    input logic [                  1:0] s_csr_bresp,
    input logic                         s_csr_bvalid,
    input logic                         s_csr_bready,
    input logic [       CSR_ADDR_W-1:0] s_csr_araddr,
    input logic                         s_csr_arvalid,
    input logic                         s_csr_arready,
    input logic [       CSR_DATA_W-1:0] s_csr_rdata,
    input logic [                  1:0] s_csr_rresp,
    input logic                         s_csr_rvalid,
    input logic                         s_csr_rready,
    input logic                         irq,
    input logic [CSR_EVENT_COUNT_W-1:0] event_count,
    input logic [           LOST_W-1:0] event_accepted,
    input logic [           LOST_W-1:0] event_lost,
    input logic                         event_pop_taken,
    input logic [        CSR_INT_W-1:0] int_status,
    input logic [        CSR_INT_W-1:0] int_mask
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  localparam int DEPTH = CSR_EVENT_DEPTH;

  logic aw_done;
  logic w_done;
  logic b_done;
  logic ar_done;
  logic r_done;
  logic aw_open;
  logic w_open;
  logic ar_open;

  assign aw_done = s_csr_awvalid && s_csr_awready;
  assign w_done  = s_csr_wvalid && s_csr_wready;
  assign b_done  = s_csr_bvalid && s_csr_bready;
  assign ar_done = s_csr_arvalid && s_csr_arready;
  assign r_done  = s_csr_rvalid && s_csr_rready;

  // accesses open on the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_done) begin
        aw_open <= 1'b1;
      end
      if (w_done) begin
        w_open <= 1'b1;
      end
      if (b_done) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (ar_done) begin
        ar_open <= 1'b1;
      end
      if (r_done) begin
        ar_open <= 1'b0;
      end
    end
  end

  // nothing accepted or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_csr_awready && !s_csr_wready && !s_csr_arready && !s_csr_bvalid && !s_csr_rvalid);

  // responses held until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_bvalid && !s_csr_bready |=> s_csr_bvalid && $stable(
      s_csr_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_rvalid && !s_csr_rready |=> s_csr_rvalid && $stable(
      s_csr_rdata
  ) && $stable(
      s_csr_rresp
  ));

  // requests held until taken, a check of the manager
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_awvalid && !s_csr_awready |=> s_csr_awvalid && $stable(
      s_csr_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_wvalid && !s_csr_wready |=> s_csr_wvalid && $stable(
      s_csr_wdata
  ) && $stable(
      s_csr_wstrb
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_arvalid && !s_csr_arready |=> s_csr_arvalid && $stable(
      s_csr_araddr
  ));

  // one write and one read at a time
  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open |-> !s_csr_awready);
  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n) w_open |-> !s_csr_wready);
  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !s_csr_arready);
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_bvalid |-> aw_open && w_open);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_rvalid |-> ar_open);
  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_csr_bvalid |-> s_csr_bresp inside {2'b00, 2'b10})
      and (s_csr_rvalid |-> s_csr_rresp inside {2'b00, 2'b10}));

  // event queue bounds
  a_event_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(event_count) <= DEPTH);
  a_event_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(event_count) + int'(event_accepted) - int'(event_pop_taken) <= DEPTH);
  a_event_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop_taken |-> event_count != '0);
  a_event_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(event_count) == int'($past(
      event_count
  )) + int'($past(
      event_accepted
  )) - int'($past(
      event_pop_taken
  )));
  a_event_lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_lost != '0 |-> int'(event_count) == DEPTH);
  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_count == '0 |-> !int_status[CSR_INT_EVENT_LSB]);

  // interrupt follows status and mask one cycle later
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(int_status & ~int_mask)
  ));
  a_irq_reset :
  assert property (@(posedge clk) history[1] && $past(!rst_n) |-> !irq);

  // event queue
  c_event_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(event_count) == DEPTH);
  c_event_lost :
  cover property (@(posedge clk) disable iff (!rst_n) event_lost != '0);
  c_event_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq && int_status[CSR_INT_EVENT_LSB] && !int_mask[CSR_INT_EVENT_LSB]);

endmodule

bind cro_csr cro_csr_chk #(
    .EVENT_SOURCES(EVENT_SOURCES)
) u_cro_csr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_csr_awaddr   (s_csr_awaddr),
    .s_csr_awvalid  (s_csr_awvalid),
    .s_csr_awready  (s_csr_awready),
    .s_csr_wdata    (s_csr_wdata),
    .s_csr_wstrb    (s_csr_wstrb),
    .s_csr_wvalid   (s_csr_wvalid),
    .s_csr_wready   (s_csr_wready),
    .s_csr_bresp    (s_csr_bresp),
    .s_csr_bvalid   (s_csr_bvalid),
    .s_csr_bready   (s_csr_bready),
    .s_csr_araddr   (s_csr_araddr),
    .s_csr_arvalid  (s_csr_arvalid),
    .s_csr_arready  (s_csr_arready),
    .s_csr_rdata    (s_csr_rdata),
    .s_csr_rresp    (s_csr_rresp),
    .s_csr_rvalid   (s_csr_rvalid),
    .s_csr_rready   (s_csr_rready),
    .irq            (irq),
    .event_count    (event_count),
    .event_accepted (event_accepted),
    .event_lost     (event_lost),
    .event_pop_taken(event_pop_taken),
    .int_status     (int_status),
    .int_mask       (int_mask)
);
