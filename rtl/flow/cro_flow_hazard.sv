module cro_flow_hazard
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // request at the check
    input  logic                   in_valid,
    input  pipe_req_t              in_req,
    input  req_meta_t              in_meta,
    output logic                   in_take,
    output logic                   in_parked,
    // to the cache
    output logic                   out_valid,
    input  logic                   out_ready,
    output pipe_req_t              out_req,
    output logic                   out_replay,
    output lookup_e                out_status,
    // end of a flow's access
    input  logic                   divert_valid,
    input  flow_key_t              divert_key,
    input  logic                   release_valid,
    output logic                   release_ready,
    input  flow_key_t              release_key,
    // parked requests ready to go again
    output logic                   again_replay_valid,
    input  logic                   again_replay_ready,
    output logic      [PARK_W-1:0] again_replay_index,
    output logic                   again_plain_valid,
    input  logic                   again_plain_ready,
    output logic      [PARK_W-1:0] again_plain_index,
    input  logic                   token_read,
    input  logic      [PARK_W-1:0] token_read_index,
    output token_t                 token_data,
    output logic      [  PARK_W:0] park_free
);

  typedef struct packed {
    logic [PARK_W-1:0] head;
    logic [PARK_W-1:0] tail;
    logic              queued;
  } entry_t;

  logic      [HAZARD_ENTRIES-1:0] entry_valid;
  flow_key_t                      entry_key        [HAZARD_ENTRIES];
  entry_t                         entry            [HAZARD_ENTRIES];
  logic      [    PARK_SLOTS-1:0] slot_used;
  logic      [    PARK_SLOTS-1:0] slot_replay;
  logic      [        PARK_W-1:0] slot_next        [    PARK_SLOTS];

  // check
  logic      [HAZARD_ENTRIES-1:0] match;
  logic                           hit;
  logic      [      HAZARD_W-1:0] hit_index;
  logic                           free_entry_found;
  logic      [      HAZARD_W-1:0] free_entry;
  logic                           free_slot_found;
  logic      [        PARK_W-1:0] free_slot;
  logic                           out_free;
  logic                           pass;
  logic                           park;
  logic                           alloc;
  token_t                         new_token;

  // release
  logic                           rel_valid;
  flow_key_t                      rel_key;
  logic      [HAZARD_ENTRIES-1:0] rel_match;
  logic      [      HAZARD_W-1:0] rel_index;
  logic                           rel_append;
  logic                           rel_queued;
  logic                           pop;
  logic      [        PARK_W-1:0] popped;
  logic                           replay_push;
  logic                           plain_push;

  always_comb begin
    match            = '0;
    hit_index        = '0;
    free_entry_found = 1'b0;
    free_entry       = '0;
    rel_match        = '0;
    rel_index        = '0;
    for (int e = HAZARD_ENTRIES - 1; e >= 0; e--) begin
      match[e]     = entry_valid[e] && (entry_key[e] == in_req.key);
      rel_match[e] = entry_valid[e] && (entry_key[e] == rel_key);
      if (match[e]) begin
        hit_index = HAZARD_W'(unsigned'(e));
      end
      if (rel_match[e]) begin
        rel_index = HAZARD_W'(unsigned'(e));
      end
      if (!entry_valid[e]) begin
        free_entry_found = 1'b1;
        free_entry       = HAZARD_W'(unsigned'(e));
      end
    end
    free_slot_found = 1'b0;
    free_slot       = '0;
    for (int s = PARK_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        free_slot_found = 1'b1;
        free_slot       = PARK_W'(unsigned'(s));
      end
    end
  end

  assign hit = match != '0;
  assign out_free = !out_valid || out_ready;

  // an owned request was handed its entry by the release of the one ahead of it
  assign pass      = in_valid && (in_meta.owned || !hit) && out_free &&
      (in_meta.owned || free_entry_found);
  assign park = in_valid && !in_meta.owned && hit && free_slot_found;
  assign alloc = pass && !in_meta.owned;
  assign in_take = rst_n && (pass || park);
  assign in_parked = rst_n && park;

  always_comb begin
    new_token            = '0;
    new_token.meta       = in_meta;
    new_token.meta.owned = 1'b1;
    new_token.meta.entry = hit_index;
    new_token.source     = in_req.source;
    new_token.port       = in_req.port;
    new_token.slot       = in_req.slot;
    new_token.ctl        = in_req.ctl;
    new_token.ctl.key    = in_req.key;
  end

  // releases, divert first
  assign rel_valid     = rst_n && (divert_valid || release_valid);
  assign rel_key       = divert_valid ? divert_key : release_key;
  assign release_ready = rst_n && !divert_valid;
  assign rel_append    = rst_n && park && rel_valid && (hit_index == rel_index);
  assign rel_queued    = entry[rel_index].queued || rel_append;
  assign pop           = rel_valid && rel_queued;
  assign popped        = entry[rel_index].queued ? entry[rel_index].head : free_slot;
  assign replay_push   = pop && (entry[rel_index].queued ? slot_replay[popped] : in_meta.replay);
  assign plain_push    = pop && !replay_push;

  // entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (rel_valid && !rel_queued) begin
        entry_valid[rel_index] <= 1'b0;
      end
      if (alloc && rst_n) begin
        entry_valid[free_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc && rst_n) begin
      entry_key[free_entry]    <= in_req.key;
      entry[free_entry].queued <= 1'b0;
    end

    // park and pop on the same entry in one cycle
    if (rel_append) begin
      if (entry[rel_index].queued) begin
        if (entry[rel_index].head == entry[rel_index].tail) begin
          entry[rel_index].head <= free_slot;
        end else begin
          entry[rel_index].head <= slot_next[entry[rel_index].head];
        end
        entry[rel_index].tail   <= free_slot;
        entry[rel_index].queued <= 1'b1;
      end
    end else begin
      if (pop) begin
        if (entry[rel_index].head == entry[rel_index].tail) begin
          entry[rel_index].queued <= 1'b0;
        end else begin
          entry[rel_index].head <= slot_next[entry[rel_index].head];
        end
      end
      if (park && rst_n) begin
        if (entry[hit_index].queued) begin
          entry[hit_index].tail <= free_slot;
        end else begin
          entry[hit_index].head   <= free_slot;
          entry[hit_index].tail   <= free_slot;
          entry[hit_index].queued <= 1'b1;
        end
      end
    end
  end

  // park slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
      park_free <= (PARK_W + 1)'(PARK_SLOTS);
    end else begin
      if (token_read) begin
        slot_used[token_read_index] <= 1'b0;
      end
      if (park) begin
        slot_used[free_slot] <= 1'b1;
      end
      park_free <= park_free + (PARK_W + 1)'(token_read) - (PARK_W + 1)'(park);
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      slot_replay[free_slot] <= in_meta.replay;
      if (entry[hit_index].queued && !(rel_append && entry[rel_index].head == entry[rel_index].tail))
      begin
        slot_next[entry[hit_index].tail] <= free_slot;
      end
    end
  end

  cro_ram_1r1w #(
      .WIDTH(TOKEN_W),
      .DEPTH(PARK_SLOTS)
  ) u_tokens (
      .clk  (clk),
      .we   (park),
      .waddr(free_slot),
      .wdata(new_token),
      .re   (token_read),
      .raddr(token_read_index),
      .rdata(token_data)
  );

  // parked requests whose turn has come; every parked request has its own slot, so the
  // fifos never fill
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic            replay_fifo_ready;
  logic            plain_fifo_ready;
  logic [PARK_W:0] replay_fifo_count;
  logic [PARK_W:0] plain_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(PARK_W),
      .DEPTH(PARK_SLOTS)
  ) u_replay_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (replay_push),
      .in_ready (replay_fifo_ready),
      .in_data  (popped),
      .out_valid(again_replay_valid),
      .out_ready(again_replay_ready),
      .out_data (again_replay_index),
      .count    (replay_fifo_count)
  );

  cro_fifo #(
      .WIDTH(PARK_W),
      .DEPTH(PARK_SLOTS)
  ) u_plain_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plain_push),
      .in_ready (plain_fifo_ready),
      .in_data  (popped),
      .out_valid(again_plain_valid),
      .out_ready(again_plain_ready),
      .out_data (again_plain_index),
      .count    (plain_fifo_count)
  );

  // stage register towards the cache
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= pass;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && pass) begin
      out_req    <= in_req;
      out_replay <= in_meta.replay;
      out_status <= in_meta.status;
    end
  end

endmodule
