module cro_mem_tag_table
  import cro_pkg::*;
#(
    localparam int READ_IDS  = READS_IN_FLIGHT,
    localparam int READ_ID_W = $clog2(READ_IDS),
    localparam int CLIENT_W  = $clog2(MEM_CLIENTS),
    localparam int COUNT_W   = $clog2(READ_IDS + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     alloc_ready,
    output logic     [READ_ID_W-1:0] alloc_id,
    input  logic                     alloc,
    input  logic     [ CLIENT_W-1:0] alloc_client,
    input  mem_tag_t                 alloc_tag,
    input  logic                     lookup,
    input  logic     [READ_ID_W-1:0] lookup_id,
    output logic     [ CLIENT_W-1:0] lookup_client,
    output mem_tag_t                 lookup_tag,
    input  logic                     release_valid,
    input  logic     [READ_ID_W-1:0] release_id,
    output logic     [  COUNT_W-1:0] in_flight
);

  localparam int ENTRY_W = CLIENT_W + MEM_TAG_W;

  logic [READ_IDS-1:0] free;
  logic [ ENTRY_W-1:0] read_entry;

  // lowest free id
  always_comb begin
    alloc_id = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (free[i]) begin
        alloc_id = i[READ_ID_W-1:0];
      end
    end
  end

  assign alloc_ready = rst_n && (free != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free      <= '1;
      in_flight <= '0;
    end else begin
      for (int i = 0; i < READ_IDS; i++) begin
        if (alloc && (alloc_id == i[READ_ID_W-1:0])) begin
          free[i] <= 1'b0;
        end else if (release_valid && (release_id == i[READ_ID_W-1:0])) begin
          free[i] <= 1'b1;
        end
      end
      in_flight <= in_flight + COUNT_W'(alloc) - COUNT_W'(release_valid);
    end
  end

  cro_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(READ_IDS)
  ) u_entries (
      .clk  (clk),
      .we   (alloc),
      .waddr(alloc_id),
      .wdata({alloc_client, alloc_tag}),
      .re   (lookup),
      .raddr(lookup_id),
      .rdata(read_entry)
  );

  assign {lookup_client, lookup_tag} = read_entry;

endmodule
