module cro_seg_cover_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       s3_valid,
    input seg_req_t   s3_req,
    input logic       stale,
    input logic       cut,
    input decide_t    decision,
    input seg_array_t image,
    input logic       ram_we,
    input seg_array_t ram_wdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  // packets that store payload, and the first segment they touch
  logic                   payload;
  logic                   store;
  logic                   single;
  logic                   merge;
  seg_entry_t             first_entry;
  seq_t                   packet_stop;
  logic                   covers_start;
  logic                   covers_end;
  logic                   overlap;
  logic [SEG_COUNT_W-1:0] holes_written;

  assign payload = s3_valid && !stale && s3_req.kind == REQ_OP &&
      s3_req.op.op inside {SEG_DATA, SEG_DATAGRAM} && s3_req.op.length != '0;
  assign store = payload && !cut;
  assign single = decision.touch_any && decision.first == decision.last;
  assign merge = decision.touch_any && decision.first != decision.last;
  assign first_entry = image.entries[decision.first];
  assign packet_stop = s3_req.op.seq + seq_t'(s3_req.op.length);
  assign covers_start = !seq_lt(first_entry.start, s3_req.op.seq);
  assign covers_end = !seq_lt(packet_stop, seg_stop(first_entry));
  assign overlap = store && decision.overlap_valid[decision.first];

  // hole-filling case
  c_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      payload && cut && !decision.touch_any && image.header.count != '0);
  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) payload && cut && decision.touch_any);
  c_prepend :
  cover property (@(posedge clk) disable iff (!rst_n) store && single && decision.pre_len != '0);
  c_append :
  cover property (@(posedge clk) disable iff (!rst_n) store && single && decision.post_len != '0);
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) store && merge);
  c_merge_draining_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      store && merge && decision.first == '0 && image.entries[0].draining);
  c_new_segment :
  cover property (@(posedge clk) disable iff (!rst_n)
      store && !decision.touch_any && !decision.ninth);

  // segments per direction, the draining head not counted
  assign holes_written = ram_wdata.header.count - SEG_COUNT_W'(ram_wdata.header.count != '0 &&
      ram_wdata.entries[0].draining);

  c_holes_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(0));
  c_holes_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(1));
  c_holes_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(2));
  c_holes_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(3));
  c_holes_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(4));
  c_holes_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(5));
  c_holes_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(6));
  c_holes_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(7));
  c_holes_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_we && ram_wdata.header.live && holes_written == SEG_COUNT_W'(8));
  c_ninth_refused :
  cover property (@(posedge clk) disable iff (!rst_n) store && decision.ninth);

  // overlap with the first touched segment, by policy and place
  c_first_wins_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_FIRST_WINS && covers_start && !covers_end);
  c_first_wins_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_FIRST_WINS && !covers_start && !covers_end);
  c_first_wins_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_FIRST_WINS && !covers_start && covers_end);
  c_last_wins_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_LAST_WINS && covers_start && !covers_end);
  c_last_wins_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_LAST_WINS && !covers_start && !covers_end);
  c_last_wins_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      overlap && s3_req.op.policy == POLICY_LAST_WINS && !covers_start && covers_end);

endmodule

bind cro_seg_front cro_seg_cover_chk u_cro_seg_cover_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s3_valid (s3_valid),
    .s3_req   (s3_req),
    .stale    (stale),
    .cut      (cut),
    .decision (decision),
    .image    (image),
    .ram_we   (ram_we),
    .ram_wdata(ram_wdata)
);
