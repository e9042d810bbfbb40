module cro_seg_store_chk
  import cro_pkg::*;
  import cro_seg_pkg::*;
  import cro_seg_store_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          store_ready,
    input logic                          gram_granted,
    input logic                          head_valid,
    input logic                          head_ready,
    input plan_t                         head_plan,
    input logic                          take,
    input plan_t                         packet_plan,
    input logic                          issued_valid,
    input logic                          issued_ready,
    input plan_t                         issued_plan,
    input logic                          event_valid,
    input logic                          event_ready,
    input event_t                        event_data,
    input logic        [      PLANS-1:0] mine,
    input logic                          go,
    input logic                          running,
    input logic                          waiting,
    input logic                          node_read,
    input logic                          after_valid,
    input logic                          after_done,
    input plan_seq_t                     after,
    input plan_t                         run_plan,
    input logic                          rd_req_valid,
    input logic                          rd_req_ready,
    input mem_addr_t                     rd_req_addr,
    input mem_beats_t                    rd_req_beats,
    input mem_tag_t                      rd_req_tag,
    input logic                          rd_rsp_valid,
    input mem_tag_t                      rd_rsp_tag,
    input logic        [STORE_READS-1:0] reading_busy,
    input logic                          wr_req_valid,
    input logic                          wr_req_ready,
    input mem_addr_t                     wr_req_addr,
    input data_t                         wr_req_data,
    input keep_t                         wr_req_strb,
    input store_slot_t                   wr_slot,
    input logic                          wq_push,
    input logic                          wq_ready,
    input logic        [            6:0] write_room,
    input logic        [            6:0] wr_slot_writes,
    input logic                          x_issue,
    input logic                          x_earlier,
    input logic        [ BUFFER_PTR_W:0] buffer_used,
    input logic        [ STORE_SLOT_W:0] slots_used,
    input logic        [ STORE_SLOT_W:0] slots_waiting,
    input logic        [STORE_SLOTS-1:0] items_done,
    input logic        [STORE_SLOTS-1:0] has_overlap,
    input logic        [STORE_SLOTS-1:0] differ,
    input logic        [STORE_SLOTS-1:0] event_sent,
    input logic        [            6:0] slot_writes   [STORE_SLOTS],
    input logic        [ STORE_READ_W:0] slot_reads    [STORE_SLOTS]
);

  // $past has no history until two edges have been simulated
  logic [1:0] history = 2'b00;

  always_ff @(posedge clk) history <= {history[0], 1'b1};

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !store_ready);
  a_held_for_datagram :
  assert property (@(posedge clk) disable iff (!rst_n) gram_granted |-> !store_ready);

  // a reset leaves no plan, count or flag in any slot
  logic slots_clear;

  always_comb begin
    slots_clear = slots_used == '0 && slots_waiting == '0 && mine == '0 && items_done == '0
        && has_overlap == '0 && differ == '0 && event_sent == '0;
    for (int s = 0; s < STORE_SLOTS; s++) begin
      slots_clear &= slot_writes[s] == '0 && slot_reads[s] == '0;
    end
  end

  a_reset_slots :
  assert property (@(posedge clk) history[1] && !$past(rst_n) |-> slots_clear);

  // requests hold until taken
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !head_ready |=> head_valid && $stable(
      head_plan
  ));
  a_issued_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_valid && !issued_ready |=> issued_valid && $stable(
      issued_plan
  ));
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ));
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_beats
  ) && $stable(
      rd_req_tag
  ));
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_data
  ) && $stable(
      wr_req_strb
  ));

  // a read stays within one block
  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> {1'b0, rd_req_addr[7:6]} + {1'b0, rd_req_beats} < 3'd4);

  // plans are reported in the order this port took them, and only its own
  plan_t                        taken       [STORE_SLOTS];
  store_slot_t                  taken_in;
  store_slot_t                  taken_out;
  logic        [STORE_SLOT_W:0] taken_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_in    <= '0;
      taken_out   <= '0;
      taken_count <= '0;
    end else begin
      if (take) begin
        taken[taken_in] <= packet_plan;
        taken_in        <= taken_in + 1'b1;
      end
      if (issued_valid && issued_ready) begin
        taken_out <= taken_out + 1'b1;
      end
      taken_count <= taken_count + (STORE_SLOT_W + 1)'(take)
          - (STORE_SLOT_W + 1)'(issued_valid && issued_ready);
    end
  end

  a_report_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_valid |-> taken_count != '0 && issued_plan == taken[taken_out]);
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_count <= (STORE_SLOT_W + 1)'(STORE_SLOTS));
  a_report_mine :
  assert property (@(posedge clk) disable iff (!rst_n) issued_valid |-> mine[issued_plan]);

  // internal rule 4: a plan runs only once its wait is over, and a walk or copy reads nodes
  // only once the direction's previous plan is done
  a_run_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) history[1] && running && !$past(
      running
  ) && $past(
      rst_n
  ) |-> $past(
      waiting
  ) && $past(
      go
  ));
  // plans of one direction start in creation order: the previous plan is done or has started
  // here, so a plan never overtakes one that reaches this port later
  logic [PLANS-1:0] started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      if (waiting && go) begin
        started[run_plan] <= 1'b1;
      end
      if (issued_valid && issued_ready) begin
        started[issued_plan] <= 1'b0;
      end
    end
  end

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && go |-> !after_valid || after_done || started[after[PLAN_W-1:0]]);
  a_node_read_after :
  assert property (@(posedge clk) disable iff (!rst_n) node_read |-> !after_valid || after_done);
  a_write_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) x_issue |-> running || x_earlier);

  // block returns belong to reads in flight, chain reads of a datagram aside
  a_return_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid && rd_rsp_tag != TAG_NODE && rd_rsp_tag != TAG_GRAM |-> rd_rsp_tag < MEM_TAG_W'(STORE_READS)
      && reading_busy[rd_rsp_tag[STORE_READ_W-1:0]]);

  // the write queue never overflows and counts never drop below zero
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_ready);
  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_room <= 7'(STORE_WRITES));
  a_write_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && wr_req_ready |-> wr_slot_writes != '0);
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_used <= (BUFFER_PTR_W + 1)'(STORE_BUFFER_BEATS));

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{wr_slot};
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

endmodule

bind cro_seg_store_port cro_seg_store_chk u_cro_seg_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .store_ready   (store.ready),
    .gram_granted  (gram_granted),
    .head_valid    (head_valid),
    .head_ready    (head_ready),
    .head_plan     (head_plan),
    .take          (take),
    .packet_plan   (packet_plan),
    .issued_valid  (issued_valid),
    .issued_ready  (issued_ready),
    .issued_plan   (issued_plan),
    .event_valid   (event_valid),
    .event_ready   (event_ready),
    .event_data    (event_data),
    .mine          (mine),
    .go            (go),
    .running       (p_state == P_RUN),
    .waiting       (p_state == P_WAIT),
    .node_read     (rd.req_valid && rd.req_tag == TAG_NODE),
    .after_valid   (head.after_valid),
    .after_done    (after_done),
    .after         (head.after),
    .run_plan      (u_slots.slot_plan[current]),
    .rd_req_valid  (rd.req_valid),
    .rd_req_ready  (rd.req_ready),
    .rd_req_addr   (rd.req_addr),
    .rd_req_beats  (rd.req_beats),
    .rd_req_tag    (rd.req_tag),
    .rd_rsp_valid  (rd.rsp_valid),
    .rd_rsp_tag    (rd.rsp_tag),
    .reading_busy  (u_return.busy),
    .wr_req_valid  (wr.req_valid),
    .wr_req_ready  (wr.req_ready),
    .wr_req_addr   (wr.req_addr),
    .wr_req_data   (wr.req_data),
    .wr_req_strb   (wr.req_strb),
    .wr_slot       (wq_out.slot),
    .wq_push       (wq_push),
    .wq_ready      (wq_ready),
    .write_room    (write_room),
    .wr_slot_writes(u_slots.slot_writes[wq_out.slot]),
    .x_issue       (x_issue),
    .x_earlier     (x_slot != current),
    .buffer_used   (u_buffer.used),
    .slots_used    (u_slots.used),
    .slots_waiting (u_slots.waiting),
    .items_done    (u_slots.slot_items_done),
    .has_overlap   (u_slots.slot_has_overlap),
    .differ        (u_slots.slot_diff),
    .event_sent    (u_slots.slot_event_sent),
    .slot_writes   (u_slots.slot_writes),
    .slot_reads    (u_slots.slot_reads)
);
