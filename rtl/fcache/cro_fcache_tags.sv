module cro_fcache_tags
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // line state is cleared set by set after reset
    output logic        ready,
    // read: homes and line state one cycle after the address
    input  logic        read,
    input  fcache_set_t read_set,
    output home_t       home        [FCACHE_WAYS],
    output way_mask_t   valid,
    output way_mask_t   dirty,
    // ways a lookup or rehome reads, or the victim of an install
    input  logic        pick_valid,
    // the set, buckets and homes of the operation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t         pick_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_mask_t   busy,
    input  way_mask_t   held,
    output way_mask_t   read_mask,
    output logic        victim_found,
    output way_t        victim,
    input  logic        installed,
    // pipeline update of one line
    input  logic        home_write,
    input  fcache_set_t write_set,
    input  way_t        write_way,
    input  home_t       write_home,
    input  logic        line_update,
    input  logic        line_valid,
    input  logic        line_dirty,
    input  logic        line_used,
    // pinned ways of the registered set
    input  way_mask_t   pin
);

  way_t        turn;
  logic        clearing;
  fcache_set_t clear_set;

  typedef struct packed {
    way_mask_t dirty;
    way_t      turn;
    way_mask_t valid;
  } set_state_t;

  set_state_t  state_word;
  set_state_t  state_word_d;
  set_state_t  state_new;
  logic        state_write;
  way_mask_t   valid_c;
  way_mask_t   valid_d;
  way_t        turn_c;
  way_t        turn_d;
  way_mask_t   dirty_c;
  way_mask_t   dirty_d;

  // write enables
  way_mask_t   home_we;
  logic        state_we;
  fcache_set_t write_set_ahead;

  // The write address, data and enables drive every macro of the arrays, so the update decided
  // at D is written a cycle later. The RAMs take the address and data a cycle ahead of the
  // enable and register them, with a lane decode per macro.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_we  <= '0;
      state_we <= 1'b0;
    end else begin
      for (int w = 0; w < FCACHE_WAYS; w++) begin
        home_we[w] <= home_write && write_way == way_t'(unsigned'(w));
      end
      state_we <= state_write;
    end
  end

  assign write_set_ahead = clearing ? clear_set : write_set;

  for (genvar w = 0; w < FCACHE_WAYS; w++) begin : g_way
    cro_ram_1r1w #(
        .WIDTH      (HOME_W),
        .DEPTH      (FCACHE_SETS),
        .WRITE_AHEAD(1'b1)
    ) u_home (
        .clk  (clk),
        .we   (home_we[w]),
        .waddr(write_set_ahead),
        .wdata(write_home),
        .re   (read),
        .raddr(read_set),
        .rdata(home[w])
    );
  end

  // clear sweep of the valid bits and replacement turns, ready once its last write is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= !clearing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing  <= 1'b1;
      clear_set <= '0;
    end else if (clearing) begin
      clear_set <= clear_set + fcache_set_t'(1'b1);
      if (clear_set == fcache_set_t'(FCACHE_SETS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // the word read at admission is carried to the decision stage and written back from there,
  // which is safe because no other operation of the set is admitted in between
  assign state_write  = clearing || line_update || installed || line_used;
  assign state_word_d = {dirty_d, turn_d, valid_d};

  // a line sent to cro_tcpst is marked dirty at once rather than at its write-back, because
  // every such request writes the line back and the line cannot be replaced while in use
  always_comb begin
    state_new = state_word_d;
    if (clearing) begin
      state_new = {way_mask_t'(0), way_t'(clear_set >> 1), way_mask_t'(0)};
    end else begin
      if (line_update) begin
        state_new.valid[write_way] = line_valid;
        state_new.dirty[write_way] = line_dirty;
      end
      if (line_used) begin
        state_new.dirty[write_way] = 1'b1;
      end
      if (installed) begin
        state_new.turn = write_way + way_t'(1'b1);
      end
    end
  end

  cro_ram_1r1w #(
      .WIDTH      ($bits(set_state_t)),
      .DEPTH      (FCACHE_SETS),
      .WRITE_AHEAD(1'b1)
  ) u_state (
      .clk  (clk),
      .we   (state_we),
      .waddr(write_set_ahead),
      .wdata(state_new),
      .re   (read),
      .raddr(read_set),
      .rdata(state_word)
  );

  assign valid = state_word.valid;
  assign turn  = state_word.turn;
  assign dirty = state_word.dirty;

  always_ff @(posedge clk) begin
    valid_c <= valid;
    valid_d <= valid_c;
    turn_c  <= turn;
    turn_d  <= turn_c;
    dirty_c <= dirty;
    dirty_d <= dirty_c;
  end

  // candidates to read, and the victim of an install
  always_comb begin
    read_mask    = '0;
    victim_found = 1'b0;
    victim       = '0;
    for (int w = 0; w < FCACHE_WAYS; w++) begin
      case (pick_op.kind)
        OP_LOOKUP: begin
          read_mask[w] = valid[w] && (home[w].in_stash ||
              home[w].bucket == pick_op.bucket1 || home[w].bucket == pick_op.bucket2);
        end
        OP_REHOME: begin
          read_mask[w] = valid[w] && home[w] == pick_op.home_from;
        end
        OP_INSTALL: ;
        OP_DROP: ;
        default: ;
      endcase
    end
    if (pick_op.kind == OP_INSTALL) begin
      // ways are filled and replaced in turn within the set
      for (int i = FCACHE_WAYS - 1; i >= 0; i--) begin
        if (!valid[way_t'(unsigned'(i))+turn] ||
            (!pin[way_t'(unsigned'(i))+turn] && !busy[way_t'(unsigned'(i))+turn] &&
             !held[way_t'(unsigned'(i))+turn])) begin
          victim_found = 1'b1;
          victim       = way_t'(unsigned'(i)) + turn;
        end
      end
      read_mask[victim] = victim_found && valid[victim];
    end
    if (pick_op.kind == OP_DROP) begin
      victim_found = valid[pick_op.way] && !pin[pick_op.way] && !busy[pick_op.way] &&
          !held[pick_op.way];
      victim = pick_op.way;
      read_mask[victim] = victim_found;
    end
    if (!pick_valid) begin
      read_mask = '0;
    end
  end

endmodule
