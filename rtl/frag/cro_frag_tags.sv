module cro_frag_tags
  import cro_pkg::*;
  import cro_frag_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  tag_op_e                      cmd_op,
    input  tag_hash_t                    cmd_hash,
    input  tag_loc_t                     cmd_loc,
    input  desc_index_t                  cmd_desc,
    input  time_t                        cmd_time,
    input  time_t                        now,
    input  time_t                        timeout,
    output logic                         rsp_valid,
    output logic                         rsp_found,
    output desc_index_t                  rsp_desc,
    output tag_loc_t                     rsp_loc,
    output logic        [DESC_INDEX_W:0] open_count
);

  localparam int SWEEP_POSITIONS = 2 * TAG_ROWS + FRAG_STASH;
  localparam int SWEEP_W = $clog2(SWEEP_POSITIONS);
  localparam int VICTIM_W = $clog2(VICTIMS + 1);
  localparam logic [TAG_WAY_W:0] WAYS = (TAG_WAY_W + 1)'(unsigned'(TAG_WAYS));
  localparam logic [TAG_WAY_W-1:0] WAY_LAST = TAG_WAY_W'(unsigned'(TAG_WAYS - 1));
  localparam logic [SWEEP_W-1:0] SWEEP_B = SWEEP_W'(unsigned'(TAG_ROWS));
  localparam logic [SWEEP_W-1:0] SWEEP_STASH = SWEEP_W'(unsigned'(2 * TAG_ROWS));
  localparam logic [SWEEP_W-1:0] SWEEP_LAST = SWEEP_W'(unsigned'(SWEEP_POSITIONS - 1));
  localparam logic [VICTIM_W-1:0] VICTIM_B = VICTIM_W'(unsigned'(TAG_WAYS));
  localparam logic [VICTIM_W-1:0] VICTIM_LAST = VICTIM_W'(unsigned'(VICTIMS - 1));
  localparam logic [DESC_INDEX_W:0] LIST_SIZE = (DESC_INDEX_W + 1)'(unsigned'(DESCRIPTORS));
  localparam logic [TAG_ROW_W-1:0] ROW_LAST = TAG_ROW_W'(unsigned'(TAG_ROWS - 1));

  typedef enum logic [3:0] {
    T_CLEAR,
    T_IDLE,
    T_LOOKUP,
    T_ALLOC,
    T_PLACE,
    T_DISP_READ,
    T_DISP_CHECK,
    T_DISP_WRITE,
    T_REMOVE,
    T_SWEEP
  } tag_state_e;

  tag_state_e state;

  // tag rams, one per table
  logic [TAG_ENTRIES_W-1:0] ram_a_bits;
  logic [TAG_ENTRIES_W-1:0] ram_b_bits;
  logic ram_a_req;
  logic ram_a_we;
  tag_row_t ram_a_addr;
  tag_row_entries_t ram_a_wdata;
  tag_row_entries_t ram_a_rdata;
  logic ram_b_req;
  logic ram_b_we;
  tag_row_t ram_b_addr;
  tag_row_entries_t ram_b_wdata;
  tag_row_entries_t ram_b_rdata;

  cro_ram_1rw #(
      .WIDTH(TAG_ENTRIES_W),
      .DEPTH(TAG_ROWS)
  ) u_table_a (
      .clk  (clk),
      .req  (ram_a_req),
      .we   (ram_a_we),
      .addr (ram_a_addr),
      .wdata(TAG_ENTRIES_W'(ram_a_wdata)),
      .rdata(ram_a_bits)
  );

  cro_ram_1rw #(
      .WIDTH(TAG_ENTRIES_W),
      .DEPTH(TAG_ROWS)
  ) u_table_b (
      .clk  (clk),
      .req  (ram_b_req),
      .we   (ram_b_we),
      .addr (ram_b_addr),
      .wdata(TAG_ENTRIES_W'(ram_b_wdata)),
      .rdata(ram_b_bits)
  );

  assign ram_a_rdata = tag_row_entries_t'(ram_a_bits);
  assign ram_b_rdata = tag_row_entries_t'(ram_b_bits);

  // Descriptor free list: a bump pointer, then a stack of freed indices. The stack is kept in
  // words of five indices and the partial word at its top in flops, so the RAM is written a whole
  // word at a time. A folded narrow RAM would decode the lane mask of every macro from the write
  // address, and that one gate cannot drive the mask pins within the cycle.
  localparam int LIST_WORD = 5;
  localparam int LIST_WORDS = (DESCRIPTORS + LIST_WORD - 1) / LIST_WORD;
  localparam int LIST_PART_W = $clog2(LIST_WORD);
  localparam int LIST_INDEX_W = $clog2(LIST_WORDS);
  localparam logic [LIST_PART_W-1:0] PART_LAST = LIST_PART_W'(unsigned'(LIST_WORD - 1));

  typedef desc_index_t [LIST_WORD-1:0] list_word_t;

  logic [DESC_INDEX_W:0] bump;
  logic [DESC_INDEX_W:0] stack_count;
  logic stack_req;
  logic stack_we;
  desc_index_t push_desc;
  logic [LIST_PART_W-1:0] part;
  logic [LIST_INDEX_W-1:0] top_word;
  list_word_t top_entries;
  list_word_t list_wdata;
  list_word_t list_rdata;
  logic [LIST_WORD*DESC_INDEX_W-1:0] list_bits;
  logic word_write;
  logic word_read;
  logic from_word;

  // a push that completes the top word writes it, a pop that finds no partial word reads below
  assign word_write = stack_req && stack_we && part == PART_LAST;
  assign word_read  = stack_req && !stack_we && part == '0;

  always_comb begin
    list_wdata = top_entries;
    list_wdata[LIST_WORD-1] = push_desc;
  end

  cro_ram_1r1w #(
      .WIDTH(LIST_WORD * DESC_INDEX_W),
      .DEPTH(LIST_WORDS)
  ) u_free_list (
      .clk  (clk),
      .we   (word_write),
      .waddr(top_word),
      .wdata((LIST_WORD * DESC_INDEX_W)'(list_wdata)),
      .re   (word_read),
      .raddr(top_word - 1'b1),
      .rdata(list_bits)
  );

  assign list_rdata = list_word_t'(list_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part <= '0;
      top_word <= '0;
    end else if (stack_req && stack_we) begin
      part <= part == PART_LAST ? '0 : part + 1'b1;
      if (part == PART_LAST) begin
        top_word <= top_word + 1'b1;
      end
    end else if (stack_req) begin
      part <= part == '0 ? PART_LAST : part - 1'b1;
      if (part == '0) begin
        top_word <= top_word - 1'b1;
      end
    end
  end

  assign open_count = bump - stack_count;

  // command registers
  tag_hash_t hash;
  tag_loc_t loc;
  tag_row_entries_t row_a;
  tag_row_entries_t row_b;
  stash_t [FRAG_STASH-1:0] stash;
  tag_row_t clear_row;
  logic [SWEEP_W-1:0] sweep_pos;
  logic [VICTIM_W-1:0] victim;
  desc_index_t new_desc;
  desc_index_t old_desc;
  tag_t new_tag_a;
  tag_t new_tag_b;
  tag_stamp_t stamp;

  assign cmd_ready = state == T_IDLE;

  // the pushed index comes from the state alone
  always_comb begin
    push_desc = new_desc;
    if (state == T_IDLE) begin
      push_desc = cmd_desc;
    end else if (state == T_REMOVE) begin
      push_desc = old_desc;
    end
  end


  // row helpers
  function automatic logic [TAG_WAY_W:0] used(tag_row_entries_t row);
    logic [TAG_WAY_W:0] count;
    count = '0;
    for (int w = 0; w < TAG_WAYS; w++) begin
      count = count + (TAG_WAY_W + 1)'(row[w].valid);
    end
    return count;
  endfunction

  function automatic logic [TAG_WAY_W-1:0] free_way(tag_row_entries_t row);
    logic [TAG_WAY_W-1:0] way;
    way = '0;
    for (int w = TAG_WAYS - 1; w >= 0; w--) begin
      if (!row[w].valid) begin
        way = TAG_WAY_W'(unsigned'(w));
      end
    end
    return way;
  endfunction

  // the stamp counts the opening tick in steps of 1,024 ticks, so a datagram past its timeout is
  // always due. cro_frag checks the exact tick in the descriptor and keeps a due datagram that is
  // younger.
  function automatic logic due(tag_stamp_t first_stamp, time_t now_time, time_t limit);
    tag_stamp_t age;
    age = stamp_of(now_time) - first_stamp;
    return limit != '0 && age >= stamp_of(limit);
  endfunction

  // lookup compare
  logic found;
  tag_loc_t found_loc;
  desc_index_t found_desc;

  always_comb begin
    found = 1'b0;
    found_loc = '0;
    found_desc = '0;
    for (int s = FRAG_STASH - 1; s >= 0; s--) begin
      if (stash[s].valid && stash[s].row_a == hash.row_a && stash[s].row_b == hash.row_b
          && stash[s].sig == hash.sig) begin
        found = 1'b1;
        found_loc = '0;
        found_loc.in_stash = 1'b1;
        found_loc.stash = FRAG_STASH_W'(unsigned'(s));
        found_desc = stash[s].desc;
      end
    end
    for (int w = TAG_WAYS - 1; w >= 0; w--) begin
      if (ram_b_rdata[w].valid && ram_b_rdata[w].sig == hash.sig
          && ram_b_rdata[w].alt == hash.row_a) begin
        found = 1'b1;
        found_loc = '0;
        found_loc.table_b = 1'b1;
        found_loc.row = hash.row_b;
        found_loc.way = TAG_WAY_W'(unsigned'(w));
        found_desc = ram_b_rdata[w].desc;
      end
    end
    for (int w = TAG_WAYS - 1; w >= 0; w--) begin
      if (ram_a_rdata[w].valid && ram_a_rdata[w].sig == hash.sig
          && ram_a_rdata[w].alt == hash.row_b) begin
        found = 1'b1;
        found_loc = '0;
        found_loc.row = hash.row_a;
        found_loc.way = TAG_WAY_W'(unsigned'(w));
        found_desc = ram_a_rdata[w].desc;
      end
    end
  end

  // placement of a new tag
  logic [TAG_WAY_W:0] used_a;
  logic [TAG_WAY_W:0] used_b;
  logic stash_room;
  logic [FRAG_STASH_W-1:0] stash_free;
  tag_t victim_now;
  tag_row_t victim_home;
  logic victim_in_b;
  logic [TAG_WAY_W-1:0] victim_way;

  always_comb begin
    used_a = used(row_a);
    used_b = used(row_b);
    stash_room = 1'b0;
    stash_free = '0;
    for (int s = FRAG_STASH - 1; s >= 0; s--) begin
      if (!stash[s].valid) begin
        stash_room = 1'b1;
        stash_free = FRAG_STASH_W'(unsigned'(s));
      end
    end
    victim_in_b = victim >= VICTIM_B;
    victim_way  = TAG_WAY_W'(victim_in_b ? victim - VICTIM_B : victim);
    victim_now  = victim_in_b ? row_b[victim_way] : row_a[victim_way];
    victim_home = victim_in_b ? hash.row_b : hash.row_a;
  end

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  assign unused_fields = ^{loc.in_stash, loc.stash, victim_now.valid};

  // sweep compare
  logic sweep_hit;
  logic [TAG_WAY_W-1:0] sweep_way;
  logic [TAG_WAY_W-1:0] sweep_from;
  tag_row_entries_t sweep_row;

  always_comb begin
    sweep_row = sweep_pos >= SWEEP_B ? ram_b_rdata : ram_a_rdata;
    sweep_hit = 1'b0;
    sweep_way = '0;
    for (int w = TAG_WAYS - 1; w >= 0; w--) begin
      if (sweep_row[w].valid && TAG_WAY_W'(unsigned'(w)) >= sweep_from && due(
              sweep_row[w].stamp, now, timeout
          )) begin
        sweep_hit = 1'b1;
        sweep_way = TAG_WAY_W'(unsigned'(w));
      end
    end
  end

  logic [FRAG_STASH_W-1:0] sweep_stash;
  tag_row_t sweep_ram_row;

  assign sweep_stash = FRAG_STASH_W'(sweep_pos - SWEEP_STASH);
  assign sweep_ram_row = sweep_pos >= SWEEP_B ? tag_row_t'(sweep_pos - SWEEP_B)
      : tag_row_t'(sweep_pos);

  // ram drive
  always_comb begin
    ram_a_req = 1'b0;
    ram_a_we = 1'b0;
    ram_a_addr = hash.row_a;
    ram_a_wdata = row_a;
    ram_b_req = 1'b0;
    ram_b_we = 1'b0;
    ram_b_addr = hash.row_b;
    ram_b_wdata = row_b;
    stack_req = 1'b0;
    stack_we = 1'b0;

    case (state)
      T_CLEAR: begin
        ram_a_req = 1'b1;
        ram_a_we = 1'b1;
        ram_a_addr = clear_row;
        ram_a_wdata = '0;
        ram_b_req = 1'b1;
        ram_b_we = 1'b1;
        ram_b_addr = clear_row;
        ram_b_wdata = '0;
      end
      T_IDLE: begin
        if (cmd_valid) begin
          case (cmd_op)
            TAG_LOOKUP: begin
              ram_a_req  = 1'b1;
              ram_a_addr = cmd_hash.row_a;
              ram_b_req  = 1'b1;
              ram_b_addr = cmd_hash.row_b;
            end
            TAG_INSERT: begin
              stack_req = bump == LIST_SIZE && stack_count != '0;
            end
            TAG_REMOVE: begin
              ram_a_req  = !cmd_loc.in_stash && !cmd_loc.table_b;
              ram_a_addr = cmd_loc.row;
              ram_b_req  = !cmd_loc.in_stash && cmd_loc.table_b;
              ram_b_addr = cmd_loc.row;
            end
            TAG_SWEEP: begin
              ram_a_req  = sweep_pos < SWEEP_B;
              ram_a_addr = sweep_ram_row;
              ram_b_req  = sweep_pos >= SWEEP_B && sweep_pos < SWEEP_STASH;
              ram_b_addr = sweep_ram_row;
            end
            default: ;
          endcase
        end
      end
      T_DISP_READ: begin
        ram_a_req  = victim_in_b;
        ram_a_addr = victim_now.alt;
        ram_b_req  = !victim_in_b;
        ram_b_addr = victim_now.alt;
      end
      T_DISP_CHECK: begin
        // the moved victim goes to a free way of its other row
        if (!victim_in_b && used(ram_b_rdata) < WAYS) begin
          ram_b_req = 1'b1;
          ram_b_we = 1'b1;
          ram_b_addr = victim_now.alt;
          ram_b_wdata = ram_b_rdata;
          ram_b_wdata[free_way(
            ram_b_rdata
          )] =
          '{
              valid: 1'b1,
              sig: victim_now.sig,
              alt: victim_home,
              desc: victim_now.desc,
              stamp: victim_now.stamp
          };
        end
        if (victim_in_b && used(ram_a_rdata) < WAYS) begin
          ram_a_req = 1'b1;
          ram_a_we = 1'b1;
          ram_a_addr = victim_now.alt;
          ram_a_wdata = ram_a_rdata;
          ram_a_wdata[free_way(
            ram_a_rdata
          )] =
          '{
              valid: 1'b1,
              sig: victim_now.sig,
              alt: victim_home,
              desc: victim_now.desc,
              stamp: victim_now.stamp
          };
        end

        // no room anywhere: the index goes back on the stack
        if (victim == VICTIM_LAST && !stash_room && (victim_in_b ? used(
                ram_a_rdata
            ) == WAYS : used(
                ram_b_rdata
            ) == WAYS)) begin
          stack_req = 1'b1;
          stack_we  = 1'b1;
        end
      end
      T_DISP_WRITE: begin
        ram_a_req = !victim_in_b;
        ram_a_we = 1'b1;
        ram_a_wdata = row_a;
        ram_a_wdata[victim_way] = new_tag_a;
        ram_b_req = victim_in_b;
        ram_b_we = 1'b1;
        ram_b_wdata = row_b;
        ram_b_wdata[victim_way] = new_tag_b;
      end
      T_LOOKUP, T_ALLOC, T_SWEEP: begin
      end
      T_PLACE: begin
        if (used_a < WAYS && (used_a <= used_b || used_b == WAYS)) begin
          ram_a_req = 1'b1;
          ram_a_we = 1'b1;
          ram_a_wdata[free_way(row_a)] = new_tag_a;
        end else if (used_b < WAYS) begin
          ram_b_req = 1'b1;
          ram_b_we = 1'b1;
          ram_b_wdata[free_way(row_b)] = new_tag_b;
        end
      end
      T_REMOVE: begin
        ram_a_req = !loc.table_b;
        ram_a_we = 1'b1;
        ram_a_addr = loc.row;
        ram_a_wdata = ram_a_rdata;
        ram_a_wdata[loc.way].valid = 1'b0;
        ram_b_req = loc.table_b;
        ram_b_we = 1'b1;
        ram_b_addr = loc.row;
        ram_b_wdata = ram_b_rdata;
        ram_b_wdata[loc.way].valid = 1'b0;
        stack_req = 1'b1;
        stack_we = 1'b1;
      end
      default: ;
    endcase

    if (state == T_IDLE && cmd_valid && cmd_op == TAG_REMOVE && cmd_loc.in_stash) begin
      stack_req = 1'b1;
      stack_we  = 1'b1;
    end

    // no access in reset, where the state and the victim index are not yet defined
    if (!rst_n) begin
      ram_a_req = 1'b0;
      ram_b_req = 1'b0;
      stack_req = 1'b0;
    end
  end

  assign new_tag_a = '{valid: 1'b1, sig: hash.sig, alt: hash.row_b, desc: new_desc, stamp: stamp};
  assign new_tag_b = '{valid: 1'b1, sig: hash.sig, alt: hash.row_a, desc: new_desc, stamp: stamp};

  // state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_CLEAR;
      clear_row <= '0;
      victim <= '0;
      bump <= '0;
      stack_count <= '0;
      sweep_pos <= '0;
      sweep_from <= '0;
      rsp_valid <= 1'b0;
      for (int s = 0; s < FRAG_STASH; s++) begin
        stash[s].valid <= 1'b0;
      end
    end else begin
      rsp_valid <= 1'b0;
      case (state)
        T_CLEAR: begin
          clear_row <= clear_row + 1'b1;
          if (clear_row == ROW_LAST) begin
            state <= T_IDLE;
          end
        end
        T_IDLE: begin
          if (cmd_valid) begin
            case (cmd_op)
              TAG_LOOKUP: state <= T_LOOKUP;
              TAG_INSERT: begin
                if (bump != LIST_SIZE) begin
                  bump  <= bump + 1'b1;
                  state <= T_ALLOC;
                end else if (stack_count != '0) begin
                  stack_count <= stack_count - 1'b1;
                  state <= T_ALLOC;
                end else begin
                  rsp_valid <= 1'b1;
                end
              end
              TAG_REMOVE: begin
                if (cmd_loc.in_stash) begin
                  stash[cmd_loc.stash].valid <= 1'b0;
                  stack_count <= stack_count + 1'b1;
                  rsp_valid <= 1'b1;
                end else begin
                  state <= T_REMOVE;
                end
              end
              TAG_SWEEP: begin
                if (sweep_pos < SWEEP_STASH) begin
                  state <= T_SWEEP;
                end else begin
                  rsp_valid <= 1'b1;
                  sweep_pos <= sweep_pos == SWEEP_LAST ? '0 : sweep_pos + 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
        T_LOOKUP: begin
          row_a <= ram_a_rdata;
          row_b <= ram_b_rdata;
          rsp_valid <= 1'b1;
          state <= T_IDLE;
        end
        T_ALLOC: state <= T_PLACE;
        T_PLACE: begin
          victim <= '0;
          if (used_a < WAYS || used_b < WAYS) begin
            rsp_valid <= 1'b1;
            state <= T_IDLE;
          end else begin
            state <= T_DISP_READ;
          end
        end
        T_DISP_READ: state <= T_DISP_CHECK;
        T_DISP_CHECK: begin
          if (victim_in_b ? used(ram_a_rdata) < WAYS : used(ram_b_rdata) < WAYS) begin
            state <= T_DISP_WRITE;
          end else if (victim == VICTIM_LAST) begin
            if (stash_room) begin
              stash[stash_free] <= '{
                  valid: 1'b1,
                  row_a: hash.row_a,
                  row_b: hash.row_b,
                  sig: hash.sig,
                  desc: new_desc,
                  stamp: stamp
              };
            end else begin
              stack_count <= stack_count + 1'b1;
            end
            rsp_valid <= 1'b1;
            state <= T_IDLE;
          end else begin
            victim <= victim + 1'b1;
            state  <= T_DISP_READ;
          end
        end
        T_DISP_WRITE: begin
          rsp_valid <= 1'b1;
          state <= T_IDLE;
        end
        T_REMOVE: begin
          stack_count <= stack_count + 1'b1;
          rsp_valid <= 1'b1;
          state <= T_IDLE;
        end
        T_SWEEP: begin
          rsp_valid <= 1'b1;
          if (sweep_hit && sweep_way != WAY_LAST) begin
            sweep_from <= sweep_way + 1'b1;
          end else begin
            sweep_from <= '0;
            sweep_pos  <= sweep_pos + 1'b1;
          end
          state <= T_IDLE;
        end
        default: state <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == T_IDLE && cmd_valid) begin
      hash <= cmd_hash;
      loc <= cmd_loc;
      old_desc <= cmd_desc;
      stamp <= stamp_of(cmd_time);
    end
    if (state == T_IDLE && cmd_valid && cmd_op == TAG_INSERT) begin
      from_word <= bump == LIST_SIZE && part == '0;
      new_desc  <= desc_index_t'(bump);
      if (bump == LIST_SIZE) begin
        new_desc <= top_entries[part-1'b1];
      end
    end
    if (state == T_ALLOC && from_word) begin
      new_desc <= list_rdata[LIST_WORD-1];
    end
  end

  // partial top word of the stack
  always_ff @(posedge clk) begin
    if (stack_req && stack_we) begin
      top_entries[part] <= push_desc;
    end
    if (state == T_ALLOC && from_word) begin
      top_entries <= list_rdata;
    end
  end

  // responses
  always_ff @(posedge clk) begin
    case (state)
      T_IDLE: begin
        rsp_found <= 1'b0;
        rsp_desc  <= cmd_desc;
        rsp_loc   <= cmd_loc;
        if (cmd_op == TAG_SWEEP) begin
          rsp_found <= stash[sweep_stash].valid && due(stash[sweep_stash].stamp, now, timeout);
          rsp_desc <= stash[sweep_stash].desc;
          rsp_loc <= '0;
          rsp_loc.in_stash <= 1'b1;
          rsp_loc.stash <= sweep_stash;
        end
      end
      T_LOOKUP: begin
        rsp_found <= found;
        rsp_desc  <= found_desc;
        rsp_loc   <= found_loc;
      end
      T_PLACE: begin
        rsp_found <= 1'b1;
        rsp_desc  <= new_desc;
        rsp_loc   <= '0;
        if (used_a < WAYS && (used_a <= used_b || used_b == WAYS)) begin
          rsp_loc.row <= hash.row_a;
          rsp_loc.way <= free_way(row_a);
        end else begin
          rsp_loc.table_b <= 1'b1;
          rsp_loc.row <= hash.row_b;
          rsp_loc.way <= free_way(row_b);
        end
      end
      T_DISP_CHECK: begin
        rsp_found <= stash_room;
        rsp_desc <= new_desc;
        rsp_loc <= '0;
        rsp_loc.in_stash <= 1'b1;
        rsp_loc.stash <= stash_free;
      end
      T_DISP_WRITE: begin
        rsp_found <= 1'b1;
        rsp_desc <= new_desc;
        rsp_loc <= '0;
        rsp_loc.table_b <= victim_in_b;
        rsp_loc.row <= victim_home;
        rsp_loc.way <= victim_way;
      end
      T_CLEAR, T_ALLOC, T_DISP_READ, T_REMOVE: begin
      end
      T_SWEEP: begin
        rsp_found <= sweep_hit;
        rsp_desc <= sweep_row[sweep_way].desc;
        rsp_loc <= '0;
        rsp_loc.table_b <= sweep_pos >= SWEEP_B;
        rsp_loc.row <= sweep_ram_row;
        rsp_loc.way <= sweep_way;
      end
      default: ;
    endcase
  end

endmodule
