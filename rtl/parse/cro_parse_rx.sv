module cro_parse_rx
  import cro_pkg::*;
  import cro_parse_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       rx_valid,
    output logic                       rx_ready,
    input  data_t                      rx_data,
    input  keep_t                      rx_keep,
    input  logic                       rx_last,
    input  logic                       rx_error,
    input  logic       [ RING_PTR_W:0] ring_free_ptr,
    input  logic       [PORT_SLOT_W:0] slot_head,
    output logic       [PORT_SLOT_W:0] slot_tail,
    output logic                       ring_we,
    output ring_ptr_t                  ring_waddr,
    output data_t                      ring_wdata,
    output logic                       reserve_valid,
    output port_slot_t                 reserve_slot,
    output logic                       end_valid,
    output port_slot_t                 end_slot,
    output logic       [ RING_PTR_W:0] end_ring,
    output logic                       hdr_valid,
    output hdr_buf_t                   hdr_buf,
    output logic                       fe_valid,
    input  logic                       fe_ready,
    output frame_end_t                 fe_data,
    output logic                       stat_packet,
    output logic                       stat_bytes_valid,
    output logic       [         15:0] stat_bytes,
    output logic                       stat_backpressure
);

  localparam int FE_DEPTH = 32;
  localparam int FE_LIMIT = 24;
  localparam int FE_COUNT_W = $clog2(FE_DEPTH + 1);
  localparam int BEAT_IDX_W = 8;
  localparam int LEN_W = FRAME_LEN_W + 1;
  localparam logic [LEN_W-1:0] LEN_SATURATE = LEN_W'((1 << FRAME_LEN_W) - 1);
  localparam logic [BEAT_IDX_W-1:0] HDR_LAST_BEAT = BEAT_IDX_W'(HDR_BEATS - 1);

  logic [RING_PTR_W:0] ring_wr;
  logic [RING_PTR_W:0] frame_start;
  logic in_frame;
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic [LEN_W-1:0] frame_len;
  logic frame_over;
  port_slot_t frame_slot;
  ip_end_t frame_ip_end;
  logic [HDR_BEATS-2:0][DATA_W-1:0] hdr_beats;
  logic [FE_COUNT_W-1:0] fe_count;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // the ingress limit keeps room for every record, the checker asserts it
  logic fe_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  logic beat_valid;
  data_t beat_data;
  keep_t beat_keep;
  logic beat_last;
  logic beat_error;
  logic [6:0] beat_bytes;
  logic [6:0] rx_bytes;
  logic port_in_frame;

  logic accept;
  logic first;
  logic [LEN_W-1:0] len_next;
  logic over_next;
  logic write_beat;
  logic [RING_PTR_W:0] start_now;
  port_slot_t slot_now;
  logic [RING_PTR_W:0] ring_used;
  logic [PORT_SLOT_W:0] slots_used;
  data_t data_masked;

  // room checks
  // The beat in the ingress register has not reached the pointers yet, so it is counted here as
  // one more ring beat and, if it starts a frame, one more slot.
  assign ring_used = ring_wr - ring_free_ptr;
  assign slots_used = slot_tail - slot_head;
  assign port_in_frame = beat_valid ? !beat_last : in_frame;

  // a frame already started ignores enable, so a pause never cuts a frame in two
  assign rx_ready = rst_n && (enable || port_in_frame)
      && (ring_used + (RING_PTR_W + 1)'(beat_valid) < RING_BEATS[RING_PTR_W:0])
      && (port_in_frame
          || slots_used + (PORT_SLOT_W + 1)'(beat_valid && first) < PORT_SLOTS[PORT_SLOT_W:0])
      && (fe_count < FE_LIMIT[FE_COUNT_W-1:0]);

  // ingress register
  always_comb begin
    rx_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      rx_bytes = rx_bytes + 7'(rx_keep[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rx_valid && rx_ready;
    end
  end

  always_ff @(posedge clk) begin
    beat_data  <= rx_data;
    beat_keep  <= rx_keep;
    beat_last  <= rx_last;
    beat_error <= rx_error;
    beat_bytes <= rx_bytes;
  end

  assign accept = beat_valid;
  assign first  = !in_frame;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      data_masked[8*i+:8] = beat_keep[i] ? beat_data[8*i+:8] : 8'h00;
    end
  end

  assign len_next = (first ? '0 : frame_len) + LEN_W'(beat_bytes);
  assign over_next = (!first && frame_over) || (len_next > MAX_FRAME_BYTES[LEN_W-1:0]);
  assign write_beat = accept && !over_next;
  assign start_now = first ? ring_wr : frame_start;
  assign slot_now = first ? slot_tail[PORT_SLOT_W-1:0] : frame_slot;

  // ring write
  assign ring_we = write_beat;
  assign ring_waddr = ring_wr[RING_PTR_W-1:0];
  assign ring_wdata = beat_data;

  // Beats past the size limit are not written, and the last beat of an oversize frame moves the
  // write pointer back to the frame start. The slot stays and is retired as already read out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_wr <= '0;
      slot_tail <= '0;
      in_frame <= 1'b0;
      beat_idx <= '0;
      frame_len <= '0;
      frame_over <= 1'b0;
    end else if (accept) begin
      if (beat_last && over_next) begin
        ring_wr <= start_now;
      end else if (write_beat) begin
        ring_wr <= ring_wr + 1'b1;
      end
      if (first) begin
        slot_tail <= slot_tail + 1'b1;
      end
      in_frame   <= !beat_last;
      beat_idx   <= beat_last ? '0 : (&beat_idx ? beat_idx : beat_idx + 1'b1);
      frame_len  <= (len_next > LEN_SATURATE) ? LEN_SATURATE : len_next;
      frame_over <= over_next;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && first) begin
      frame_start <= ring_wr;
      frame_slot  <= slot_tail[PORT_SLOT_W-1:0];
    end
  end

  // slot reservation and frame end
  assign reserve_valid = accept && first;
  assign reserve_slot = slot_tail[PORT_SLOT_W-1:0];
  assign end_valid = accept && beat_last;
  assign end_slot = slot_now;
  assign end_ring = over_next ? start_now : ring_wr + (RING_PTR_W + 1)'(write_beat);

  // ip end from the first beat, used to mask the tail sum
  always_ff @(posedge clk) begin
    logic [15:0] type0;
    logic [15:0] type1;
    logic [15:0] type2;
    logic tag1;
    logic tag2;
    logic [15:0] ether_type;
    logic [4:0] l3;
    logic [15:0] v4_len;
    logic [15:0] v6_len;
    if (accept && first) begin
      type0 = be16(beat_data[8*12+:8], beat_data[8*13+:8]);
      type1 = be16(beat_data[8*16+:8], beat_data[8*17+:8]);
      type2 = be16(beat_data[8*20+:8], beat_data[8*21+:8]);
      tag1 = type0 == TPID_CTAG || type0 == TPID_STAG;
      tag2 = tag1 && (type1 == TPID_CTAG || type1 == TPID_STAG);
      ether_type = tag2 ? type2 : (tag1 ? type1 : type0);
      l3 = tag2 ? 5'd22 : (tag1 ? 5'd18 : 5'd14);
      v4_len = tag2 ? be16(beat_data[8*24+:8], beat_data[8*25+:8]) :
          (tag1 ? be16(beat_data[8*20+:8], beat_data[8*21+:8]) :
           be16(beat_data[8*16+:8], beat_data[8*17+:8]));
      v6_len = tag2 ? be16(beat_data[8*26+:8], beat_data[8*27+:8]) :
          (tag1 ? be16(beat_data[8*22+:8], beat_data[8*23+:8]) :
           be16(beat_data[8*18+:8], beat_data[8*19+:8]));
      if (ether_type == ETH_IPV4) begin
        frame_ip_end <= IP_END_W'(l3) + IP_END_W'(v4_len);
      end else if (ether_type == ETH_IPV6) begin
        frame_ip_end <= IP_END_W'(l3) + IPV6_HDR_BYTES[IP_END_W-1:0] + IP_END_W'(v6_len);
      end else begin
        frame_ip_end <= '0;
      end
    end
  end

  // header window capture
  always_ff @(posedge clk) begin
    if (accept && beat_idx < HDR_LAST_BEAT) begin
      hdr_beats[beat_idx[1:0]] <= data_masked;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
    end else begin
      hdr_valid <= accept
          && (beat_idx == HDR_LAST_BEAT || (beat_last && beat_idx <= HDR_LAST_BEAT));
    end
  end

  always_ff @(posedge clk) begin
    if (accept && beat_idx <= HDR_LAST_BEAT) begin
      for (int b = 0; b < HDR_BEATS; b++) begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (BEAT_IDX_W'(unsigned'(b)) < beat_idx) begin
            hdr_buf[b*BEAT_BYTES+i] <= hdr_beats[b%(HDR_BEATS-1)][8*i+:8];
          end else if (BEAT_IDX_W'(unsigned'(b)) == beat_idx) begin
            hdr_buf[b*BEAT_BYTES+i] <= data_masked[8*i+:8];
          end else begin
            hdr_buf[b*BEAT_BYTES+i] <= 8'h00;
          end
        end
      end
    end
  end

  // tail sum over bytes past the header window
  logic t0_valid;
  logic t0_first;
  logic t0_last;
  data_t t0_data;
  logic [6:0] t0_limit;
  frame_end_t t0_end;
  logic t1_valid;
  logic t1_first;
  logic t1_last;
  logic [7:0][19:0] t1_sum;
  frame_end_t t1_end;
  logic t2_valid;
  logic t2_first;
  logic t2_last;
  logic [1:0][21:0] t2_sum;
  frame_end_t t2_end;
  logic t3_valid;
  logic [31:0] tail_acc;
  logic [31:0] tail_next;
  frame_end_t t3_end;
  logic t4_valid;
  frame_end_t t4_end;
  ip_end_t beat_base;
  ip_end_t beat_limit;

  assign beat_base  = IP_END_W'(beat_idx) << BEAT_BYTES_W;
  assign beat_limit = frame_ip_end > beat_base ? frame_ip_end - beat_base : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t0_valid <= 1'b0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      t4_valid <= 1'b0;
    end else begin
      t0_valid <= accept;
      t1_valid <= t0_valid;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid && t2_last;
      t4_valid <= t3_valid;
    end
  end

  always_ff @(posedge clk) begin
    t0_first <= first;
    t0_last  <= beat_last;
    t0_data  <= data_masked;
    if (beat_idx <= HDR_LAST_BEAT) begin
      t0_limit <= '0;
    end else begin
      t0_limit <= beat_limit > BEAT_BYTES[IP_END_W-1:0] ? BEAT_BYTES[6:0] : 7'(beat_limit);
    end
    t0_end.slot <= slot_now;
    t0_end.ring_start <= start_now[RING_PTR_W-1:0];
    t0_end.frame_len <= (len_next > LEN_SATURATE) ? '1 : FRAME_LEN_W'(len_next);
    t0_end.mac_error <= beat_error;
    t0_end.oversize <= over_next;
    t0_end.tail_sum <= '0;
  end

  always_ff @(posedge clk) begin
    logic [15:0] word;
    logic [19:0] group;
    t1_first <= t0_first;
    t1_last  <= t0_last;
    t1_end   <= t0_end;
    for (int g = 0; g < 8; g++) begin
      group = '0;
      for (int k = 0; k < 4; k++) begin
        word = {
          (7'(unsigned'(8 * g + 2 * k)) < t0_limit) ? t0_data[8*(8*g+2*k)+:8] : 8'h00,
          (7'(unsigned'(8 * g + 2 * k + 1)) < t0_limit) ? t0_data[8*(8*g+2*k+1)+:8] : 8'h00
        };
        group = group + 20'(word);
      end
      t1_sum[g] <= group;
    end
  end

  always_ff @(posedge clk) begin
    t2_first <= t1_first;
    t2_last <= t1_last;
    t2_end <= t1_end;
    t2_sum[0] <= 22'(t1_sum[0]) + 22'(t1_sum[1]) + 22'(t1_sum[2]) + 22'(t1_sum[3]);
    t2_sum[1] <= 22'(t1_sum[4]) + 22'(t1_sum[5]) + 22'(t1_sum[6]) + 22'(t1_sum[7]);
  end

  assign tail_next = (t2_first ? '0 : tail_acc) + 32'(t2_sum[0]) + 32'(t2_sum[1]);

  always_ff @(posedge clk) begin
    if (t2_valid) begin
      tail_acc <= tail_next;
    end
    t3_end <= t2_end;
    t3_end.tail_sum <= '0;
    t4_end <= t3_end;
    t4_end.tail_sum <= fold32(tail_acc);
  end

  // frame end records wait here for their header results
  cro_fifo #(
      .WIDTH(FRAME_END_W),
      .DEPTH(FE_DEPTH)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t4_valid),
      .in_ready (fe_in_ready),
      .in_data  (t4_end),
      .out_valid(fe_valid),
      .out_ready(fe_ready),
      .out_data (fe_data),
      .count    (fe_count)
  );

  // statistics
  assign stat_packet = accept && beat_last;
  assign stat_bytes_valid = accept;
  assign stat_bytes = 16'(beat_bytes);
  assign stat_backpressure = rst_n && enable && rx_valid && !rx_ready;

endmodule
