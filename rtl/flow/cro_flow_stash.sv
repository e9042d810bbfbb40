module cro_flow_stash
  import cro_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    // key search
    input  flow_key_t                        find_key,
    output logic                             find_hit,
    output logic         [      STASH_W-1:0] find_slot,
    // free slot, never the one being displaced
    input  logic                             exclude_valid,
    input  logic         [      STASH_W-1:0] exclude_slot,
    output logic                             free_found,
    output logic         [      STASH_W-1:0] free_slot,
    // one write and one read a cycle
    input  logic                             write,
    input  logic         [      STASH_W-1:0] write_slot,
    input  flow_record_t                     write_record,
    input  logic                             write_keep,
    input  logic                             read,
    input  logic         [      STASH_W-1:0] read_slot,
    output flow_record_t                     read_record,
    // entries for re-insertion
    output logic         [STASH_ENTRIES-1:0] used,
    input  logic         [      STASH_W-1:0] peek_slot,
    output flow_key_t                        peek_key,
    output logic         [        STASH_W:0] used_count
);

  flow_key_t             key        [STASH_ENTRIES];
  logic      [STASH_W:0] count_next;

  always_comb begin
    find_hit   = 1'b0;
    find_slot  = '0;
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = STASH_ENTRIES - 1; s >= 0; s--) begin
      if (used[s] && key[s] == find_key) begin
        find_hit  = 1'b1;
        find_slot = STASH_W'(unsigned'(s));
      end
      if (!used[s] && !(exclude_valid && exclude_slot == STASH_W'(unsigned'(s)))) begin
        free_found = 1'b1;
        free_slot  = STASH_W'(unsigned'(s));
      end
    end
  end

  assign peek_key = key[peek_slot];

  always_comb begin
    count_next = used_count;
    if (write && (write_keep != used[write_slot])) begin
      count_next = write_keep ? used_count + 1'b1 : used_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      used       <= '0;
      used_count <= '0;
    end else begin
      if (write) begin
        used[write_slot] <= write_keep;
      end
      used_count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      key[write_slot] <= write_record.fields.key;
    end
  end

  cro_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(STASH_ENTRIES)
  ) u_records (
      .clk  (clk),
      .we   (write),
      .waddr(write_slot),
      .wdata(write_record),
      .re   (read),
      .raddr(read_slot),
      .rdata(read_record)
  );

endmodule
