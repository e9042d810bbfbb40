module cro_fcache_miss
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // search by key, lines held for replays
    input  flow_key_t                  find_key,
    output logic                       find_hit,
    output logic         [ MISS_W-1:0] find_index,
    output miss_state_e                find_state,
    input  fcache_set_t                held_set,
    output way_mask_t                  held,
    // entry fields for maintenance operations
    input  logic         [ MISS_W-1:0] info_index,
    output flow_key_t                  info_key,
    output fcache_set_t                info_set,
    output home_t                      info_home,
    // pipeline actions
    input  logic                       alloc,
    input  miss_state_e                alloc_state,
    input  flow_key_t                  alloc_key,
    input  bucket_t                    alloc_bucket1,
    input  bucket_t                    alloc_bucket2,
    input  fcache_set_t                alloc_set,
    input  logic         [   WB_W-1:0] alloc_wait,
    input  logic                       join_valid,
    input  logic         [ MISS_W-1:0] join_index,
    input  queued_t                    token,
    input  logic                       pop,
    input  logic         [ MISS_W-1:0] pop_index,
    output logic                       pop_last,
    input  logic                       installed,
    input  logic                       install_failed,
    input  logic         [ MISS_W-1:0] install_index,
    input  way_t                       install_way,
    input  logic                       rehomed,
    input  logic         [ MISS_W-1:0] rehome_index,
    input  home_t                      rehome_home,
    // outside events
    input  logic                       fill_valid,
    input  logic         [ MISS_W-1:0] fill_entry,
    input  lookup_e                    fill_status,
    input  flow_record_t               fill_record,
    input  home_t                      fill_home,
    input  logic                       fill_read,
    input  logic         [ MISS_W-1:0] fill_read_index,
    output flow_record_t               fill_read_record,
    input  logic         [ MISS_W-1:0] refusal_index,
    output logic                       refusal_no_handle,
    input  logic                       wb_left,
    input  logic         [   WB_W-1:0] wb_left_index,
    // requests
    input  logic                       miss_hold,
    output logic                       miss_valid,
    input  logic                       miss_ready,
    output logic         [ MISS_W-1:0] miss_entry,
    output flow_key_t                  miss_key,
    output bucket_t                    miss_bucket1,
    output bucket_t                    miss_bucket2,
    output logic                       miss_create,
    output logic                       install_valid,
    output logic         [ MISS_W-1:0] install_index_out,
    input  logic                       install_taken,
    output logic                       replay_valid,
    input  logic                       replay_ready,
    output pipe_req_t                  replay_req,
    output lookup_e                    replay_status,
    output logic         [   MISS_W:0] entries_free,
    output logic         [QUEUE_W+1:0] slots_free
);

  localparam int COUNT_W = QUEUE_W + 1;
  localparam int BACKOFF = 16;

  typedef enum logic [1:0] {
    SN_IDLE,
    SN_READ,
    SN_PRESENT
  } send_state_e;

  miss_state_e                    state           [MISS_ENTRIES];
  flow_key_t                      key             [MISS_ENTRIES];
  bucket_t                        bucket1         [MISS_ENTRIES];
  bucket_t                        bucket2         [MISS_ENTRIES];
  fcache_set_t                    set             [MISS_ENTRIES];
  way_t                           way             [MISS_ENTRIES];
  home_t                          home            [MISS_ENTRIES];
  lookup_e                        status          [MISS_ENTRIES];
  logic        [MISS_ENTRIES-1:0] first;
  logic        [MISS_ENTRIES-1:0] create;
  logic        [        WB_W-1:0] wait_wb         [MISS_ENTRIES];
  logic        [MISS_ENTRIES-1:0] need_miss;
  logic        [MISS_ENTRIES-1:0] need_install;
  logic        [     QUEUE_W-1:0] head            [MISS_ENTRIES];
  logic        [     QUEUE_W-1:0] send            [MISS_ENTRIES];
  logic        [     QUEUE_W-1:0] tail            [MISS_ENTRIES];
  logic        [     COUNT_W-1:0] count           [MISS_ENTRIES];
  logic        [     COUNT_W-1:0] unsent          [MISS_ENTRIES];

  logic        [ QUEUE_SLOTS-1:0] slot_used;
  logic        [     QUEUE_W-1:0] next_slot       [ QUEUE_SLOTS];
  logic        [     QUEUE_W-1:0] new_slot;
  logic        [     QUEUE_W-1:0] send_next;
  logic        [     QUEUE_W-1:0] head_next;
  logic        [      MISS_W-1:0] alloc_index;
  logic                           take_slot;
  logic        [     QUEUE_W-1:0] free_slot_index;
  logic                           free_slot;

  // sender
  send_state_e                    send_state;
  logic        [      MISS_W-1:0] sender;
  logic                           send_found;
  logic        [      MISS_W-1:0] send_pick;
  queued_t                        send_token;
  logic                           send_fire;
  logic                           restart;
  logic        [     QUEUE_W-1:0] read_slot;
  logic                           read_token;

  logic        [             4:0] backoff;
  logic                           miss_found;
  logic        [      MISS_W-1:0] miss_pick;
  logic                           miss_held;
  logic        [      MISS_W-1:0] miss_held_entry;
  logic                           install_found;
  logic        [      MISS_W-1:0] install_pick;
  logic                           other_found;
  logic        [      MISS_W-1:0] other_pick;
  logic                           install_held;

  // searches
  always_comb begin
    find_hit      = 1'b0;
    find_index    = '0;
    held          = '0;
    alloc_index   = '0;
    send_found    = 1'b0;
    send_pick     = '0;
    miss_found    = 1'b0;
    miss_pick     = '0;
    install_found = 1'b0;
    install_pick  = '0;
    other_found   = 1'b0;
    other_pick    = '0;
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      if (state[e] != M_FREE && key[e] == find_key) begin
        find_hit   = 1'b1;
        find_index = MISS_W'(unsigned'(e));
      end
      if (state[e] == M_REPLAY && set[e] == held_set) begin
        held[way[e]] = 1'b1;
      end
      if (state[e] == M_FREE) begin
        alloc_index = MISS_W'(unsigned'(e));
      end
      if ((state[e] == M_REPLAY || state[e] == M_NOREC) && unsent[e] != '0) begin
        send_found = 1'b1;
        send_pick  = MISS_W'(unsigned'(e));
      end
      if (need_miss[e]) begin
        miss_found = 1'b1;
        miss_pick  = MISS_W'(unsigned'(e));
      end
      if (need_install[e]) begin
        install_found = 1'b1;
        install_pick  = MISS_W'(unsigned'(e));
      end
      if (need_install[e] && install_index_out != MISS_W'(unsigned'(e))) begin
        other_found = 1'b1;
        other_pick  = MISS_W'(unsigned'(e));
      end
    end
    new_slot = '0;
    for (int s = QUEUE_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        new_slot = QUEUE_W'(unsigned'(s));
      end
    end
  end

  assign find_state = state[find_index];
  assign info_key = key[info_index];
  assign info_set = set[info_index];
  assign info_home = home[info_index];

  // a refusal names the stash in its home when the stash was full, otherwise no handle was left
  assign refusal_no_handle = !home[refusal_index].in_stash;

  // requests to the table engine and the pipeline
  // an offered miss stays offered until the engine takes it
  assign miss_entry = miss_held ? miss_held_entry : miss_pick;
  assign miss_valid = rst_n && (miss_held || (miss_found && !miss_hold));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_held <= 1'b0;
    end else begin
      miss_held <= miss_valid && !miss_ready;
    end
  end

  always_ff @(posedge clk) begin
    miss_held_entry <= miss_entry;
  end

  assign miss_key      = key[miss_entry];
  assign miss_bucket1  = bucket1[miss_entry];
  assign miss_bucket2  = bucket2[miss_entry];
  assign miss_create   = create[miss_entry];
  assign install_valid = rst_n && install_held && backoff == '0;

  // The next install is chosen a cycle ahead and offered from registers, so admission reads the
  // set of a registered entry. The choice without the offered entry is made alongside and taken
  // when admission takes the offer, to keep the take off the priority search.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_held <= 1'b0;
    end else begin
      install_held <= install_taken ? other_found : install_found;
    end
    install_index_out <= install_taken ? other_pick : install_pick;
  end

  // queue slots
  assign take_slot       = alloc || join_valid;
  assign free_slot       = pop;
  assign free_slot_index = head[pop_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
    end else begin
      if (free_slot) begin
        slot_used[free_slot_index] <= 1'b0;
      end
      if (take_slot) begin
        slot_used[new_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid) begin
      next_slot[tail[join_index]] <= new_slot;
    end
  end

  cro_ram_1r1w #(
      .WIDTH(QUEUED_W),
      .DEPTH(QUEUE_SLOTS)
  ) u_queue (
      .clk  (clk),
      .we   (take_slot),
      .waddr(new_slot),
      .wdata(token),
      .re   (read_token),
      .raddr(read_slot),
      .rdata(send_token)
  );

  cro_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(MISS_ENTRIES)
  ) u_fill (
      .clk  (clk),
      .we   (fill_valid),
      .waddr(fill_entry),
      .wdata(fill_record),
      .re   (fill_read),
      .raddr(fill_read_index),
      .rdata(fill_read_record)
  );

  // replays, one token at a time
  assign read_token = send_state == SN_IDLE && send_found;
  assign read_slot = send[send_pick];
  assign restart = send_state == SN_READ && state[sender] == M_NOREC && !first[sender] &&
      send_token.create;
  assign replay_valid = send_state == SN_PRESENT;
  assign send_fire = replay_valid && replay_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_state <= SN_IDLE;
    end else begin
      case (send_state)
        SN_IDLE: begin
          if (send_found) begin
            sender     <= send_pick;
            send_state <= SN_READ;
          end
        end
        SN_READ: send_state <= restart ? SN_IDLE : SN_PRESENT;
        SN_PRESENT: begin
          if (replay_ready) begin
            send_state <= SN_IDLE;
          end
        end
        default: send_state <= SN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (send_state == SN_READ) begin
      replay_req <= '0;
      replay_req.source <= send_token.source;
      replay_req.port <= send_token.port;
      replay_req.slot <= send_token.slot;
      replay_req.key <= key[sender];
      replay_req.bucket1 <= bucket1[sender];
      replay_req.bucket2 <= bucket2[sender];
      replay_req.set <= set[sender];
      replay_req.ctl <= send_token.ctl;
      replay_req.desc.key <= key[sender];
      replay_status      <= first[sender] ? status[sender] :
          (state[sender] == M_REPLAY ? LOOKUP_FOUND : LOOKUP_ABSENT);
    end
  end

  // entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        state[e] <= M_FREE;
      end
      need_miss    <= '0;
      need_install <= '0;
      backoff      <= '0;
    end else begin
      if (backoff != '0) begin
        backoff <= backoff - 5'd1;
      end
      if (miss_valid && miss_ready) begin
        need_miss[miss_entry] <= 1'b0;
      end
      if (install_taken) begin
        need_install[install_index_out] <= 1'b0;
      end

      if (fill_valid) begin
        if (fill_status == LOOKUP_FOUND || fill_status == LOOKUP_CREATED) begin
          state[fill_entry]        <= M_FILLED;
          need_install[fill_entry] <= 1'b1;
        end else begin
          state[fill_entry] <= M_NOREC;
        end
      end

      for (int e = 0; e < MISS_ENTRIES; e++) begin
        if (wb_left && state[e] == M_WBWAIT && wait_wb[e] == wb_left_index) begin
          state[e]     <= M_LOOKUP;
          need_miss[e] <= 1'b1;
        end
      end

      if (restart) begin
        state[sender]     <= M_LOOKUP;
        need_miss[sender] <= 1'b1;
      end
      if (installed) begin
        state[install_index] <= M_REPLAY;
      end
      if (install_failed) begin
        need_install[install_index] <= 1'b1;
        backoff                     <= 5'(BACKOFF);
      end
      if (alloc) begin
        state[alloc_index]     <= alloc_state;
        need_miss[alloc_index] <= alloc_state == M_LOOKUP;
      end
      if (pop && count[pop_index] == COUNT_W'(1'b1)) begin
        state[pop_index] <= M_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      status[fill_entry] <= fill_status;
      home[fill_entry]   <= fill_home;
      first[fill_entry]  <= 1'b1;
    end
    if (send_state == SN_READ && !restart) begin
      first[sender] <= 1'b0;
    end
    if (restart) begin
      create[sender] <= 1'b1;
    end
    if (installed) begin
      way[install_index] <= install_way;
    end
    if (rehomed) begin
      home[rehome_index] <= rehome_home;
    end
    if (alloc) begin
      key[alloc_index]     <= alloc_key;
      bucket1[alloc_index] <= alloc_bucket1;
      bucket2[alloc_index] <= alloc_bucket2;
      set[alloc_index]     <= alloc_set;
      wait_wb[alloc_index] <= alloc_wait;
      create[alloc_index]  <= token.create;
      first[alloc_index]   <= 1'b0;
    end
  end

  // queues, whose links are read once for the sender and once for the popped entry
  assign send_next = next_slot[send[sender]];
  assign head_next = next_slot[head[pop_index]];

  always_ff @(posedge clk) begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      logic [COUNT_W-1:0] unsent_after;
      unsent_after = unsent[e] - COUNT_W'(send_fire && sender == MISS_W'(unsigned'(e)));
      if (send_fire && sender == MISS_W'(unsigned'(e))) begin
        send[e] <= send_next;
      end
      if (join_valid && join_index == MISS_W'(unsigned'(e))) begin
        tail[e]  <= new_slot;
        count[e] <= count[e] + COUNT_W'(1'b1);
        if (unsent_after == '0) begin
          send[e] <= new_slot;
        end
        unsent_after = unsent_after + COUNT_W'(1'b1);
      end
      if (pop && pop_index == MISS_W'(unsigned'(e))) begin
        head[e]  <= head_next;
        count[e] <= count[e] - COUNT_W'(1'b1);
      end
      unsent[e] <= unsent_after;
      if (alloc && alloc_index == MISS_W'(unsigned'(e))) begin
        head[e]   <= new_slot;
        send[e]   <= new_slot;
        tail[e]   <= new_slot;
        count[e]  <= COUNT_W'(1'b1);
        unsent[e] <= COUNT_W'(1'b1);
      end
    end
  end

  assign pop_last = count[pop_index] == COUNT_W'(1'b1);

  // free entries and queue slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_free <= (MISS_W + 1)'(MISS_ENTRIES);
      slots_free   <= (COUNT_W + 1)'(QUEUE_SLOTS);
    end else begin
      entries_free <= entries_free - (MISS_W + 1)'(alloc) +
          (MISS_W + 1)'(pop && count[pop_index] == COUNT_W'(1'b1));
      slots_free <= slots_free - (COUNT_W + 1)'(take_slot) + (COUNT_W + 1)'(free_slot);
    end
  end

endmodule
