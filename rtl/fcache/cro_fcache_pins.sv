module cro_fcache_pins
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // a rehome pins a line or an arrived fill
    input  logic                     add,
    input  flow_key_t                add_key,
    input  logic                     add_on_line,
    input  fcache_set_t              add_set,
    input  way_t                     add_way,
    input  logic        [MISS_W-1:0] add_entry,
    // an install moves the pin of its fill to the line
    input  logic                     installed,
    input  logic        [MISS_W-1:0] install_entry,
    input  fcache_set_t              install_set,
    input  way_t                     install_way,
    // the engine's writes are issued
    input  logic                     unpin,
    input  flow_key_t                unpin_key,
    // pinned ways of one set
    input  fcache_set_t              query_set,
    output way_mask_t                query_pin
);

  localparam int PIN_W = $clog2(PINS);

  typedef struct packed {
    logic              valid;
    flow_key_t         key;
    logic              on_line;
    fcache_set_t       set;
    way_t              way;
    logic [MISS_W-1:0] entry;
  } pin_t;

  pin_t             pins       [PINS];
  logic [ PINS-1:0] used;
  logic             hit;
  logic [PIN_W-1:0] hit_index;
  logic [PIN_W-1:0] free_index;

  for (genvar p = 0; p < PINS; p++) begin : g_used
    assign used[p] = pins[p].valid;
  end

  always_comb begin
    hit        = 1'b0;
    hit_index  = '0;
    free_index = '0;
    for (int p = PINS - 1; p >= 0; p--) begin
      if (used[p] && pins[p].key == unpin_key) begin
        hit       = unpin;
        hit_index = PIN_W'(unsigned'(p));
      end
      if (!used[p]) begin
        free_index = PIN_W'(unsigned'(p));
      end
    end
  end

  // the list is the only record of a line's pin, so an unpin needs no write to the set state
  always_comb begin
    query_pin = '0;
    for (int p = 0; p < PINS; p++) begin
      if (pins[p].valid && pins[p].on_line && pins[p].set == query_set) begin
        query_pin[pins[p].way] = 1'b1;
      end
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PINS; p++) begin
        pins[p].valid <= 1'b0;
      end
    end else begin
      for (int p = 0; p < PINS; p++) begin
        if (installed && pins[p].valid && !pins[p].on_line && pins[p].entry == install_entry) begin
          pins[p].on_line <= 1'b1;
          pins[p].set     <= install_set;
          pins[p].way     <= install_way;
        end
      end
      if (hit) begin
        pins[hit_index].valid <= 1'b0;
      end
      if (add) begin
        pins[free_index] <= '{
            valid: 1'b1,
            key: add_key,
            on_line: add_on_line,
            set: add_set,
            way: add_way,
            entry: add_entry
        };
      end
    end
  end

endmodule
