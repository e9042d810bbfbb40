module cro_seg_reserve
  import cro_pkg::*;
  import cro_seg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // operations from the array pipe
    input  logic                              build_valid,
    input  seg_build_t                        build,
    input  logic       [5:0]                  held,
    output logic                              room,
    // reservations
    output logic                              reserve_valid,
    input  logic                              reserve_ready,
    output logic       [RESERVE_BLOCKS_W-1:0] reserve_blocks,
    output logic       [ RESERVE_NODES_W-1:0] reserve_nodes,
    output logic                              reserve_array,
    output logic                              reserve_quota,
    output logic       [       BLOCK_PTR_W:0] reserve_dir_blocks,
    output flow_id_t                          reserve_flow_id,
    output logic                              reserve_dir,
    output seq_t                              reserve_seq,
    output frame_len_t                        reserve_length,
    input  logic                              grant_valid,
    input  reserve_e                          grant,
    // the operation at the head, once its reservation is decided
    output logic                              head_valid,
    output store_outcome_e                    head_outcome,
    output seg_build_t                        head,
    input  logic                              take
);

  localparam int BUILD_DEPTH = 16;

  typedef enum logic [1:0] {
    R_IDLE,
    R_ASK,
    R_WAIT,
    R_DONE
  } r_state_e;

  // operations wait here for their reservation
  logic                          fifo_valid;
  logic                          fifo_pop;
  seg_build_t                    fifo_head;
  logic [$clog2(BUILD_DEPTH+1)-1:0] fifo_count;
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH($bits(seg_build_t)),
      .DEPTH(BUILD_DEPTH)
  ) u_builds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_valid),
      .in_ready (fifo_in_ready),
      .in_data  (build),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  // An operation can still reach the queue from the four pipe stages, the four second passes
  // and every parked request, so those are kept free. The queue never refuses an entry.
  assign room = 7'(fifo_count) + 7'(held) <= 7'(unsigned'(BUILD_DEPTH - 4 - 4));

  // reservation
  r_state_e       r_state;
  store_outcome_e r_outcome;
  logic           r_needs;

  // the quota counts only segments behind a hole, so flushed and queued bytes are left out
  function automatic logic [BLOCK_PTR_W:0] quota_blocks(seq_t next_seq,
                                                        logic [SEG_COUNT_W-1:0] count,
                                                        seg_entry_t [ARRAY_ENTRIES-1:0] entries);
    logic [BLOCK_PTR_W:0] sum;
    seq_t                 distance;
    sum = '0;
    for (int e = 0; e < ARRAY_ENTRIES; e++) begin
      distance = next_seq - entries[e].start;
      if (SEG_COUNT_W'(unsigned'(e)) < count && distance[SEQ_W-1]) begin
        sum = sum + (BLOCK_PTR_W + 1)'(entries[e].blocks);
      end
    end
    return sum;
  endfunction

  // A packet at or before the in-order point adds nothing behind a hole, so only one that starts
  // after it is held to the quota.
  function automatic logic seq_after(seq_t a, seq_t b);
    seq_t difference;
    difference = b - a;
    return difference[SEQ_W-1];
  endfunction

  assign r_needs = fifo_head.decision.blocks != '0 || fifo_head.decision.nodes != '0 ||
      fifo_head.new_array;

  assign reserve_valid      = r_state == R_ASK;
  assign reserve_blocks     = fifo_head.decision.blocks;
  assign reserve_nodes      = fifo_head.decision.nodes;
  assign reserve_array      = fifo_head.new_array;
  assign reserve_quota      = seq_after(fifo_head.op.seq, fifo_head.header.next_seq);
  assign reserve_dir_blocks = quota_blocks(fifo_head.header.next_seq, fifo_head.header.count,
                                           fifo_head.entries);
  assign reserve_flow_id    = fifo_head.op.flow_id;
  assign reserve_dir        = fifo_head.op.dir;
  assign reserve_seq        = fifo_head.op.seq;
  assign reserve_length     = fifo_head.op.length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_state <= R_IDLE;
    end else begin
      case (r_state)
        R_IDLE: begin
          if (fifo_valid) begin
            r_state <= (fifo_head.decision.root_full || fifo_head.decision.entry_full ||
                        !r_needs) ? R_DONE : R_ASK;
          end
        end
        R_ASK: begin
          if (reserve_ready) begin
            r_state <= R_WAIT;
          end
        end
        R_WAIT: begin
          if (grant_valid) begin
            r_state <= R_DONE;
          end
        end
        R_DONE: begin
          if (take) begin
            r_state <= R_IDLE;
          end
        end
        default: r_state <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (r_state == R_IDLE) begin
      r_outcome <= fifo_head.decision.root_full || fifo_head.decision.entry_full ?
          STORE_FLUSHED : STORE_DONE;
    end else if (r_state == R_WAIT && grant_valid) begin
      r_outcome <= grant == RESERVE_OK ? STORE_DONE :
          grant == RESERVE_QUOTA ? STORE_FLUSHED : STORE_REFUSED;
    end
  end

  assign fifo_pop = r_state == R_DONE && take;

  assign head_valid   = r_state == R_DONE;
  assign head_outcome = r_outcome;
  assign head         = fifo_head;

endmodule
