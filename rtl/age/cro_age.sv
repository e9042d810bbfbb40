module cro_age
  import cro_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the enable bit and the prescaler are read here
    input  cfg_t  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output time_t now
);

  logic [31:0] prescale;
  logic [31:0] limit;
  logic        tick;

  // tick prescaler, 0 and 1 both tick every cycle
  always_ff @(posedge clk) begin
    limit <= (cfg.tick_cycles == '0) ? '0 : cfg.tick_cycles - 32'd1;
  end

  assign tick = prescale >= limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale <= '0;
    end else if (!cfg.enable || tick) begin
      prescale <= '0;
    end else begin
      prescale <= prescale + 32'd1;
    end
  end

  // time base in ticks, wrapping at 2^24
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (cfg.enable && tick) begin
      now <= now + TIME_W'(unsigned'(1));
    end
  end

endmodule
