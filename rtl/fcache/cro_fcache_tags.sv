module cro_fcache_tags
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // read: homes one cycle after the address, state of the registered set
    input  logic        read,
    input  fcache_set_t read_set,
    input  fcache_set_t state_set,
    output home_t       home           [FCACHE_WAYS],
    output way_mask_t   valid,
    output way_mask_t   dirty,
    output way_mask_t   pin,
    // replacement turn of the set, moved past each installed line
    output way_t        turn,
    input  logic        installed,
    // pipeline update of one line
    input  logic        home_write,
    input  fcache_set_t write_set,
    input  way_t        write_way,
    input  home_t       write_home,
    input  logic        line_update,
    input  logic        line_valid,
    input  logic        line_dirty,
    input  logic        line_pin_update,
    input  logic        line_pin,
    // record write-back and unpin
    input  logic        dirty_set,
    input  fcache_set_t dirty_set_index,
    input  way_t        dirty_way,
    input  logic        unpin,
    input  fcache_set_t unpin_set,
    input  way_t        unpin_way
);

  way_mask_t valid_bits[FCACHE_SETS];
  way_mask_t dirty_bits[FCACHE_SETS];
  way_mask_t pin_bits  [FCACHE_SETS];
  way_t      turn_bits [FCACHE_SETS];

  for (genvar w = 0; w < FCACHE_WAYS; w++) begin : g_way
    cro_ram_1r1w #(
        .WIDTH(HOME_W),
        .DEPTH(FCACHE_SETS)
    ) u_home (
        .clk  (clk),
        .we   (home_write && write_way == way_t'(unsigned'(w))),
        .waddr(write_set),
        .wdata(write_home),
        .re   (read),
        .raddr(read_set),
        .rdata(home[w])
    );
  end

  assign valid = valid_bits[state_set];
  assign dirty = dirty_bits[state_set];
  assign pin   = pin_bits[state_set];
  assign turn  = turn_bits[state_set];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < FCACHE_SETS; s++) begin
        valid_bits[s] <= '0;
        pin_bits[s]   <= '0;
        // the first line of a set goes to way set[2:1], so sets spread over the banks
        turn_bits[s]  <= way_t'(unsigned'(s) >> 1);
      end
    end else begin
      if (line_update) begin
        valid_bits[write_set][write_way] <= line_valid;
      end
      if (installed) begin
        turn_bits[write_set] <= write_way + way_t'(1'b1);
      end
      if (unpin) begin
        pin_bits[unpin_set][unpin_way] <= 1'b0;
      end
      if (line_pin_update) begin
        pin_bits[write_set][write_way] <= line_pin;
      end
    end
  end

  // the write-back of a line in use and a pipeline update never meet on one line
  always_ff @(posedge clk) begin
    if (line_update) begin
      dirty_bits[write_set][write_way] <= line_dirty;
    end
    if (dirty_set) begin
      dirty_bits[dirty_set_index][dirty_way] <= 1'b1;
    end
  end

endmodule
