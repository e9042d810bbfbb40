module cro_seg_store_buffer
  import cro_pkg::*;
  import cro_seg_store_pkg::*;
#(
    parameter int BUFFER_BEATS = STORE_BUFFER_BEATS,
    parameter int PACKETS      = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
           cro_pay_if.sink                  store,
    // a packet that must follow a datagram still being read waits at its first beat
    input  logic                            order_hold,
    // a datagram read from its chain, written while the store stream is held between packets
    input  logic                            gram_hold,
    output logic                            gram_granted,
    output logic           [BUFFER_PTR_W:0] gram_space,
    input  logic                            gram_write,
    input  data_t                           gram_data,
    input  logic                            gram_push,
    output logic                            gram_push_ready,
    input  plan_t                           gram_plan,
    input  packet_beats_t                   gram_beats,
    // whole packets, in arrival order
    output logic                            packet_valid,
    input  logic                            packet_ready,
    output plan_t                           packet_plan,
    output buffer_ptr_t                     packet_base,
    output packet_beats_t                   packet_beats,
    // space of the oldest packet returned
    input  logic                            release_valid,
    input  packet_beats_t                   release_beats,
    // 64 payload bytes from a byte address of a packet, one cycle later
    input  logic                            read_valid,
    input  buffer_ptr_t                     read_base,
    input  src_addr_t                       read_addr,
    output data_t                           read_data
);

  localparam int BANK_DEPTH = BUFFER_BEATS / 2;
  localparam int BANK_W = $clog2(BANK_DEPTH);
  localparam int PACKET_W = PLAN_W + BUFFER_PTR_W + PACKET_BEATS_W;

  logic          [       BUFFER_PTR_W:0] write_ptr;
  logic          [       BUFFER_PTR_W:0] used;
  logic                                  accept;
  logic                                  in_packet;
  buffer_ptr_t                           base;
  packet_beats_t                         beats;
  logic                                  fifo_ready;
  logic                                  push;
  logic          [$clog2(PACKETS+1)-1:0] fifo_count;

  logic                                  write;
  data_t                                 write_data;

  // a beat is taken only with room for it and for its packet's descriptor
  assign store.ready = rst_n && fifo_ready && (used < (BUFFER_PTR_W + 1)'(unsigned'(BUFFER_BEATS)))
      && !gram_granted && (in_packet || !order_hold);
  assign accept = store.valid && store.ready;
  assign push = (accept && store.last) || gram_push;

  assign gram_granted = gram_hold && !in_packet;
  assign gram_space = (BUFFER_PTR_W + 1)'(unsigned'(BUFFER_BEATS)) - used;
  assign gram_push_ready = fifo_ready;
  assign write = accept || gram_write;
  assign write_data = gram_write ? gram_data : store.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      used      <= '0;
      in_packet <= 1'b0;
      base      <= '0;
      beats     <= '0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (accept) begin
        in_packet <= !store.last;
        if (!in_packet) begin
          base  <= write_ptr[BUFFER_PTR_W-1:0];
          beats <= packet_beats_t'(1);
        end else begin
          beats <= beats + 1'b1;
        end
      end
      used <= used + (BUFFER_PTR_W + 1)'(write)
          - (release_valid ? (BUFFER_PTR_W + 1)'(release_beats) : '0);
    end
  end

  cro_fifo #(
      .WIDTH(PACKET_W),
      .DEPTH(PACKETS)
  ) u_packets (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(fifo_ready),
      .in_data(gram_push ? {
        gram_plan, write_ptr[BUFFER_PTR_W-1:0] - buffer_ptr_t'(gram_beats), gram_beats
      } : {
        store.meta.plan,
        in_packet ? base : write_ptr[BUFFER_PTR_W-1:0],
        in_packet ? beats + 1'b1 : packet_beats_t'(1)
      }),
      .out_valid(packet_valid),
      .out_ready(packet_ready),
      .out_data({packet_plan, packet_base, packet_beats}),
      .count(fifo_count)
  );

  // even and odd beats in two banks, so a read gets any two neighbouring beats
  buffer_ptr_t                    beat;
  logic        [      BANK_W-1:0] even_addr;
  logic        [      BANK_W-1:0] odd_addr;
  data_t                          even_data;
  data_t                          odd_data;
  logic                           odd_first;
  logic        [BEAT_BYTES_W-1:0] shift;

  assign beat      = read_base + buffer_ptr_t'(read_addr >>> BEAT_BYTES_W);
  assign even_addr = BANK_W'((beat + 1'b1) >> 1);
  assign odd_addr  = BANK_W'(beat >> 1);

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BANK_DEPTH)
  ) u_even (
      .clk  (clk),
      .we   (write && !write_ptr[0]),
      .waddr(BANK_W'(write_ptr[BUFFER_PTR_W-1:1])),
      .wdata(write_data),
      .re   (read_valid),
      .raddr(even_addr),
      .rdata(even_data)
  );

  cro_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BANK_DEPTH)
  ) u_odd (
      .clk  (clk),
      .we   (write && write_ptr[0]),
      .waddr(BANK_W'(write_ptr[BUFFER_PTR_W-1:1])),
      .wdata(write_data),
      .re   (read_valid),
      .raddr(odd_addr),
      .rdata(odd_data)
  );

  always_ff @(posedge clk) begin
    if (read_valid) begin
      odd_first <= beat[0];
      shift     <= unsigned'(read_addr[BEAT_BYTES_W-1:0]);
    end
  end

  logic [2*DATA_W-1:0] pair;

  assign pair      = odd_first ? {even_data, odd_data} : {odd_data, even_data};
  assign read_data = DATA_W'(pair >> {shift, 3'b000});

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{fifo_count, store.keep, store.meta};
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule
