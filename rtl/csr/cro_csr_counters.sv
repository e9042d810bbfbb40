module cro_csr_counters
  import cro_pkg::*;
  import cro_csr_pkg::*;
#(
    localparam int AMOUNT_W = 16,
    localparam int HALF_W   = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ STATS-1:0]               inc,
    input  logic [ STATS-1:0][AMOUNT_W-1:0] amount,
    input  logic [ STATS-1:0][  HALF_W-1:0] level,
    input  logic                            read_en,
    input  logic [STAT_W-1:0]               read_index,
    input  logic                            read_high,
    output logic [HALF_W-1:0]               read_data,
    output logic                            read_error
);

  function automatic logic stat_mapped(int index);
    return (index < REASONS)
        || (index >= int'(STAT_FRAG_FRAGMENTS) && index <= int'(STAT_FRAG_MALFORMED))
        || (index >= STAT_REASON_SLOTS && index <= int'(STAT_AXI_ERRORS1))
        || (index >= int'(STAT_SWEEP_BUCKETS) && index <= int'(STAT_PRESSURE_FLUSHES));
  endfunction

  function automatic logic stat_gauge(int index);
    return (index == int'(STAT_STASH_OCCUPANCY)) || (index == int'(STAT_FREE_BLOCKS))
        || (index == int'(STAT_FREE_NODES)) || (index == int'(STAT_FREE_SEG_ARRAYS));
  endfunction

  logic [STATS-1:0][HALF_W-1:0] count_low;
  logic [STATS-1:0][HALF_W-1:0] count_high;
  logic [STATS-1:0] count_carry;
  logic [STATS-1:0] mapped;
  logic [STATS-1:0] gauge;

  // the carry out of the low word reaches the high word one cycle later, so a read
  // adds the pending carry to the high word
  for (genvar i = 0; i < STATS; i++) begin : g_counter
    assign mapped[i] = stat_mapped(i);
    assign gauge[i]  = stat_gauge(i);

    if (stat_mapped(i) && !stat_gauge(i)) begin : g_count
      logic inc_q;
      logic [AMOUNT_W-1:0] amount_q;
      logic [HALF_W-1:0] low;
      logic [HALF_W-1:0] high;
      logic carry;

      // input stage
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          inc_q <= 1'b0;
        end else begin
          inc_q <= inc[i];
        end
      end

      always_ff @(posedge clk) begin
        amount_q <= amount[i];
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          low   <= '0;
          high  <= '0;
          carry <= 1'b0;
        end else begin
          high <= high + HALF_W'(carry);
          if (inc_q) begin
            {carry, low} <= {1'b0, low} + (HALF_W + 1)'(amount_q);
          end else begin
            carry <= 1'b0;
          end
        end
      end

      assign count_low[i]   = low;
      assign count_high[i]  = high;
      assign count_carry[i] = carry;
    end else begin : g_none
      // unmapped indices and gauges take no increments
      /* verilator lint_off UNUSEDSIGNAL */
      // slang lint_off unused-but-set-variable
      logic unused;
      // slang lint_on unused-but-set-variable
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused = inc[i] ^ (^amount[i]);

      assign count_low[i] = '0;
      assign count_high[i] = '0;
      assign count_carry[i] = 1'b0;
    end
  end

  // read stage one, select
  logic select_valid;
  logic select_high;
  logic select_gauge;
  logic select_mapped;
  logic [HALF_W-1:0] select_low;
  logic [HALF_W-1:0] select_upper;
  logic select_carry;
  logic [HALF_W-1:0] select_level;
  logic [HALF_W-1:0] shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      select_high   <= read_high;
      select_gauge  <= gauge[read_index];
      select_mapped <= mapped[read_index];
      select_low    <= count_low[read_index];
      select_upper  <= count_high[read_index];
      select_carry  <= count_carry[read_index];
      select_level  <= level[read_index];
    end
  end

  // read stage two, carry and shadow
  logic [HALF_W-1:0] upper_sum;

  assign upper_sum = select_gauge ? '0 : select_upper + HALF_W'(select_carry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (select_valid && select_mapped && !select_high) begin
      shadow <= upper_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      read_error <= !select_mapped;
      if (!select_mapped) begin
        read_data <= '0;
      end else if (select_high) begin
        read_data <= shadow;
      end else if (select_gauge) begin
        read_data <= select_level;
      end else begin
        read_data <= select_low;
      end
    end
  end

endmodule
