module cro_fcache_wb
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  mem_addr_t               base,
    // search by key
    input  flow_key_t               find_key,
    output logic                    find_hit,
    output logic         [WB_W-1:0] find_index,
    output flow_record_t            find_record,
    // push and drop
    input  logic                    push,
    input  flow_key_t               push_key,
    input  home_t                   push_home,
    input  flow_record_t            push_record,

    input  logic                              drop,
    input  logic                [   WB_W-1:0] drop_index,
    output logic                [     WB_W:0] free_count,
    // to the home
    input  logic                              hold,
           cro_mem_wr_if.client               mem_wr,
    output logic                              stash_wb_valid,
    input  logic                              stash_wb_ready,
    output logic                [STASH_W-1:0] stash_wb_slot,
    output flow_record_t                      stash_wb_record,
    output logic                              offering,
    output logic                              left,
    output logic                [   WB_W-1:0] left_index,
    output logic                              deleting
);

  logic         [WB_ENTRIES-1:0] used;
  logic         [WB_ENTRIES-1:0] deleted;
  flow_key_t                     key              [WB_ENTRIES];
  home_t                         home             [WB_ENTRIES];
  flow_record_t                  record           [WB_ENTRIES];
  logic                          pick_found;
  logic         [      WB_W-1:0] pick;
  logic                          issue_found;
  logic         [      WB_W-1:0] issue;
  logic                          issue_held;
  logic         [      WB_W-1:0] issue_held_index;
  logic                          issue_stash;
  logic                          issued;
  logic         [        WB_W:0] free_next;
  logic         [      WB_W-1:0] push_index;

  always_comb begin
    find_hit   = 1'b0;
    find_index = '0;
    push_index = '0;
    pick_found = 1'b0;
    pick       = '0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      if (used[i] && key[i] == find_key) begin
        find_hit   = 1'b1;
        find_index = WB_W'(unsigned'(i));
      end
      if (!used[i]) begin
        push_index = WB_W'(unsigned'(i));
      end
      if (used[i]) begin
        pick_found = 1'b1;
        pick       = WB_W'(unsigned'(i));
      end
    end
  end

  assign find_record = record[find_index];

  // one entry at a time to its home, none while a rehome may take one, and an offered
  // entry stays offered until taken
  assign issue_found = issue_held || pick_found;
  assign issue = issue_held ? issue_held_index : pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_held <= 1'b0;
    end else begin
      issue_held <= (mem_wr.req_valid || stash_wb_valid) && !issued;
    end
  end

  always_ff @(posedge clk) begin
    issue_held_index <= issue;
  end

  assign issue_stash = home[issue].in_stash;
  assign mem_wr.req_valid = rst_n && issue_found && !issue_stash && (issue_held || !hold);
  assign mem_wr.req_addr = base + (mem_addr_t'(home[issue].bucket) << 8) +
      (mem_addr_t'(home[issue].way) << 6);
  assign mem_wr.req_data = data_t'(record[issue]);
  assign mem_wr.req_strb = '1;
  assign mem_wr.req_ack = 1'b0;
  assign mem_wr.req_tag = '0;
  assign stash_wb_valid = rst_n && issue_found && issue_stash && (issue_held || !hold);
  assign stash_wb_slot = home[issue].stash_slot;
  assign stash_wb_record = record[issue];
  assign issued = (mem_wr.req_valid && mem_wr.req_ready) || (stash_wb_valid && stash_wb_ready);

  assign offering = mem_wr.req_valid || stash_wb_valid;
  assign deleting = (used & deleted) != '0;
  assign left = issued || drop;
  assign left_index = drop ? drop_index : issue;

  always_comb begin
    free_next = free_count + (WB_W + 1)'(issued) + (WB_W + 1)'(drop) - (WB_W + 1)'(push);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used       <= '0;
      free_count <= (WB_W + 1)'(WB_ENTRIES);
    end else begin
      if (issued) begin
        used[issue] <= 1'b0;
      end
      if (drop) begin
        used[drop_index] <= 1'b0;
      end
      if (push) begin
        used[push_index] <= 1'b1;
      end
      free_count <= free_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      key[push_index]     <= push_key;
      home[push_index]    <= push_home;
      record[push_index]  <= push_record;
      deleted[push_index] <= !push_record.fields.valid;
    end
  end

endmodule
