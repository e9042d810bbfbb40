module cro_seg_store_slots
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_store_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // a plan head taken for a complete packet
    input  logic                      take,
    input  plan_t                     take_plan,
    input  buffer_ptr_t               take_base,
    input  packet_beats_t             take_beats,
    input  plan_head_t                take_head,
    output logic                      full,
    output logic                      queued,
    // the plan of the run stage
    input  logic                      start,
    input  store_slot_t               start_slot,
    input  store_slot_t               current,
    input  logic                      run_done,
    output plan_head_t                head,
    output buffer_ptr_t               base,
    output logic          [PLANS-1:0] mine,
    input  logic                      overlap,
    input  seq_t                      overlap_seq,
    input  frame_len_t                overlap_bytes,
    // writes and block reads of each slot
    input  logic                      write_issue,
    input  store_slot_t               write_issue_slot,
    input  logic                      write_return,
    input  store_slot_t               write_return_slot,
    input  logic                      write_accept,
    input  store_slot_t               write_accept_slot,
    input  logic                      read_issue,
    input  logic                      read_done,
    input  store_slot_t               read_done_slot,
    input  logic                      differ,
    input  store_slot_t               differ_slot,
    // reports, oldest slot first
    output logic                      event_valid,
    input  logic                      event_ready,
    output event_t                    event_data,
    output logic                      issued_valid,
    input  logic                      issued_ready,
    output plan_t                     issued_plan,
    output logic                      release_valid,
    output packet_beats_t             release_beats
);

  plan_head_t                      slot_head        [STORE_SLOTS];
  plan_t                           slot_plan        [STORE_SLOTS];
  buffer_ptr_t                     slot_base        [STORE_SLOTS];
  packet_beats_t                   slot_beats       [STORE_SLOTS];
  seq_t                            slot_first_seq   [STORE_SLOTS];
  frame_len_t                      slot_overlap     [STORE_SLOTS];
  logic          [STORE_SLOTS-1:0] slot_items_done;
  logic          [STORE_SLOTS-1:0] slot_has_overlap;
  logic          [STORE_SLOTS-1:0] slot_diff;
  logic          [STORE_SLOTS-1:0] slot_event_sent;
  logic          [            6:0] slot_writes      [STORE_SLOTS];
  logic          [ STORE_READ_W:0] slot_reads       [STORE_SLOTS];
  store_slot_t                     oldest;
  store_slot_t                     fill;
  logic          [ STORE_SLOT_W:0] used;
  logic          [ STORE_SLOT_W:0] waiting;
  logic                            report;
  logic                            report_fire;

  assign full = used == (STORE_SLOT_W + 1)'(unsigned'(STORE_SLOTS));
  assign queued = waiting != '0;
  assign head = slot_head[current];
  assign base = slot_base[current];

  // a slot reports once its items ran, its writes were taken and its reads returned
  assign report = used != '0 && slot_items_done[oldest] && slot_writes[oldest] == '0
      && slot_reads[oldest] == '0;
  assign event_valid = report && slot_diff[oldest] && !slot_event_sent[oldest];
  assign issued_valid = report && (!slot_diff[oldest] || slot_event_sent[oldest]);
  assign issued_plan = slot_plan[oldest];
  assign report_fire = issued_valid && issued_ready;
  assign release_valid = report_fire;
  assign release_beats = slot_beats[oldest];

  always_comb begin
    event_data = '0;
    event_data.kind = EVENT_RETRANS_DIFFER;
    event_data.flow_id = slot_head[oldest].flow_id;
    event_data.dir = slot_head[oldest].dir;
    event_data.seq = slot_first_seq[oldest];
    event_data.detail = EVENT_DETAIL_W'({
      slot_head[oldest].policy == POLICY_LAST_WINS, slot_overlap[oldest]
    });
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest           <= '0;
      fill             <= '0;
      used             <= '0;
      waiting          <= '0;
      slot_items_done  <= '0;
      slot_has_overlap <= '0;
      slot_diff        <= '0;
      slot_event_sent  <= '0;
      mine             <= '0;
      for (int s = 0; s < STORE_SLOTS; s++) begin
        slot_writes[s] <= '0;
        slot_reads[s]  <= '0;
      end
    end else begin
      used    <= used + (STORE_SLOT_W + 1)'(take) - (STORE_SLOT_W + 1)'(report_fire);
      waiting <= waiting + (STORE_SLOT_W + 1)'(take) - (STORE_SLOT_W + 1)'(start);

      if (take) begin
        fill                   <= fill + 1'b1;
        slot_items_done[fill]  <= 1'b0;
        slot_has_overlap[fill] <= 1'b0;
        slot_diff[fill]        <= 1'b0;
        slot_event_sent[fill]  <= 1'b0;
        mine[take_plan]        <= 1'b1;
      end
      if (run_done) begin
        slot_items_done[current] <= 1'b1;
      end
      if (overlap) begin
        slot_has_overlap[current] <= 1'b1;
      end
      if (differ) begin
        slot_diff[differ_slot] <= 1'b1;
      end
      if (event_valid && event_ready) begin
        slot_event_sent[oldest] <= 1'b1;
      end
      if (report_fire) begin
        oldest                  <= oldest + 1'b1;
        mine[slot_plan[oldest]] <= 1'b0;
      end

      for (int s = 0; s < STORE_SLOTS; s++) begin
        slot_writes[s] <= slot_writes[s]
            + 7'(write_issue && write_issue_slot == store_slot_t'(s))
            + 7'(write_return && write_return_slot == store_slot_t'(s))
            - 7'(write_accept && write_accept_slot == store_slot_t'(s));
        slot_reads[s] <= slot_reads[s]
            + (STORE_READ_W + 1)'(read_issue && current == store_slot_t'(s))
            - (STORE_READ_W + 1)'(read_done && read_done_slot == store_slot_t'(s));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slot_head[fill]  <= take_head;
      slot_plan[fill]  <= take_plan;
      slot_base[fill]  <= take_base;
      slot_beats[fill] <= take_beats;
    end
    if (start) begin
      slot_overlap[start_slot] <= '0;
    end
    if (overlap) begin
      if (!slot_has_overlap[current]) begin
        slot_first_seq[current] <= overlap_seq;
      end
      slot_overlap[current] <= slot_overlap[current] + overlap_bytes;
    end
  end

endmodule
