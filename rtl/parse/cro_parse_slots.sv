module cro_parse_slots
  import cro_pkg::*;
  import cro_parse_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       reserve_valid,
    input  port_slot_t                 reserve_slot,
    input  logic                       end_valid,
    input  port_slot_t                 end_slot,
    input  logic       [ RING_PTR_W:0] end_ring,
    input  logic       [PORT_SLOT_W:0] slot_tail,
    output logic       [PORT_SLOT_W:0] slot_head,
    output logic       [ RING_PTR_W:0] ring_free_ptr,
    input  logic                       commit_valid,
    input  slot_kind_e                 commit_kind,
    input  desc_t                      commit_desc,
    input  logic                       done_valid,
    input  port_slot_t                 done_slot,
    input  logic                       reread_valid,
    output logic                       reread_ready,
    input  port_slot_t                 reread_slot,
    output logic                       reread_rsp_valid,
    output desc_t                      reread_rsp_desc,
    output logic                       desc_valid,
    input  logic                       desc_ready,
    output desc_t                      desc_data,
    output logic                       frag_valid,
    input  logic                       frag_ready,
    output desc_t                      frag_data
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  // a queue holds at most every slot, the checker asserts the room
  logic pipe_q_in_ready;
  logic [PORT_SLOT_W:0] pipe_q_count;
  logic [PORT_SLOT_W:0] frag_q_count;
  logic frag_q_in_ready;
  logic pipe_out_in_ready;
  logic frag_out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // per-slot state
  logic [PORT_SLOTS-1:0] out_done;
  logic [PORT_SLOTS-1:0] desc_pending;
  logic [PORT_SLOTS-1:0][RING_PTR_W:0] ring_end;
  logic reclaim;
  port_slot_t head_slot;

  assign head_slot = slot_head[PORT_SLOT_W-1:0];
  assign reclaim   = slot_head != slot_tail && out_done[head_slot] && !desc_pending[head_slot];

  logic send_fire;
  port_slot_t send_slot;
  logic pipe_direct;
  logic frag_direct;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_done <= '0;
      desc_pending <= '0;
    end else begin
      for (int s = 0; s < PORT_SLOTS; s++) begin
        if (reserve_valid && reserve_slot == PORT_SLOT_W'(unsigned'(s))) begin
          out_done[s] <= 1'b0;
          desc_pending[s] <= 1'b0;
        end
        if (commit_valid && port_slot_t'(commit_desc.slot) == PORT_SLOT_W'(unsigned'(s))) begin
          if (commit_kind == SLOT_DROP) begin
            out_done[s] <= 1'b1;
          end
          if ((commit_kind == SLOT_PIPE && !pipe_direct)
              || (commit_kind == SLOT_FRAG && !frag_direct)) begin
            desc_pending[s] <= 1'b1;
          end
        end
        if (done_valid && done_slot == PORT_SLOT_W'(unsigned'(s))) begin
          out_done[s] <= 1'b1;
        end
        if (send_fire && send_slot == PORT_SLOT_W'(unsigned'(s))) begin
          desc_pending[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      ring_end[end_slot] <= end_ring;
    end
  end

  // in-order reclaim of slots and ring space
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_head <= '0;
      ring_free_ptr <= '0;
    end else if (reclaim) begin
      slot_head <= slot_head + 1'b1;
      ring_free_ptr <= ring_end[head_slot];
    end
  end

  // descriptor store
  // The read address and enable are registered because they fan out to every macro of the
  // table, so a read lands two cycles after it is chosen.
  logic ram_read;
  port_slot_t ram_raddr;
  logic ram_read_q;
  port_slot_t ram_raddr_q;
  desc_t ram_rdata;

  cro_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(PORT_SLOTS)
  ) u_desc_ram (
      .clk  (clk),
      .we   (commit_valid),
      .waddr(port_slot_t'(commit_desc.slot)),
      .wdata(commit_desc),
      .re   (ram_read_q),
      .raddr(ram_raddr_q),
      .rdata(ram_rdata)
  );

  // slots waiting to send a descriptor
  logic pipe_q_valid;
  logic pipe_q_pop;
  port_slot_t pipe_q_slot;
  logic frag_q_valid;
  logic frag_q_pop;
  port_slot_t frag_q_slot;

  cro_fifo #(
      .WIDTH(PORT_SLOT_W),
      .DEPTH(PORT_SLOTS)
  ) u_pipe_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_valid && commit_kind == SLOT_PIPE && !pipe_direct),
      .in_ready (pipe_q_in_ready),
      .in_data  (port_slot_t'(commit_desc.slot)),
      .out_valid(pipe_q_valid),
      .out_ready(pipe_q_pop),
      .out_data (pipe_q_slot),
      .count    (pipe_q_count)
  );

  cro_fifo #(
      .WIDTH(PORT_SLOT_W),
      .DEPTH(PORT_SLOTS)
  ) u_frag_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_valid && commit_kind == SLOT_FRAG && !frag_direct),
      .in_ready (frag_q_in_ready),
      .in_data  (port_slot_t'(commit_desc.slot)),
      .out_valid(frag_q_valid),
      .out_ready(frag_q_pop),
      .out_data (frag_q_slot),
      .count    (frag_q_count)
  );

  // one table read a cycle: re-reads first, then the two send queues in turn
  logic [OUT_COUNT_W-1:0] pipe_out_count;
  logic [OUT_COUNT_W-1:0] frag_out_count;
  logic pipe_room;
  logic frag_room;
  logic prefer_frag;
  logic read_pipe_issued;
  logic read_frag_issued;
  logic read_reread_issued;
  logic read_pipe_q;
  logic read_frag_q;
  logic read_reread_q;

  assign reread_ready = rst_n;
  assign pipe_room = pipe_out_count + OUT_COUNT_W'(read_pipe_issued) + OUT_COUNT_W'(read_pipe_q)
      < OUT_DEPTH[OUT_COUNT_W-1:0];
  assign frag_room = frag_out_count + OUT_COUNT_W'(read_frag_issued) + OUT_COUNT_W'(read_frag_q)
      < OUT_DEPTH[OUT_COUNT_W-1:0];

  always_comb begin
    pipe_q_pop = 1'b0;
    frag_q_pop = 1'b0;
    if (!(reread_valid && reread_ready)) begin
      if (pipe_q_valid && pipe_room && (!prefer_frag || !(frag_q_valid && frag_room))) begin
        pipe_q_pop = 1'b1;
      end else if (frag_q_valid && frag_room) begin
        frag_q_pop = 1'b1;
      end
    end
  end

  // a descriptor skips its empty queue and the table read
  assign pipe_direct = commit_valid && commit_kind == SLOT_PIPE && !pipe_q_valid
      && !read_pipe_issued && !read_pipe_q && pipe_room;
  assign frag_direct = commit_valid && commit_kind == SLOT_FRAG && !frag_q_valid
      && !read_frag_issued && !read_frag_q && frag_room;

  assign send_fire = pipe_q_pop || frag_q_pop;
  assign send_slot = pipe_q_pop ? pipe_q_slot : frag_q_slot;
  assign ram_read = (reread_valid && reread_ready) || send_fire;
  assign ram_raddr = (reread_valid && reread_ready) ? reread_slot : send_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_frag <= 1'b0;
      read_pipe_issued <= 1'b0;
      read_frag_issued <= 1'b0;
      read_reread_issued <= 1'b0;
      read_pipe_q <= 1'b0;
      read_frag_q <= 1'b0;
      read_reread_q <= 1'b0;
      ram_read_q <= 1'b0;
    end else begin
      if (send_fire) begin
        prefer_frag <= pipe_q_pop;
      end
      read_pipe_issued <= pipe_q_pop;
      read_frag_issued <= frag_q_pop;
      read_reread_issued <= reread_valid && reread_ready;
      read_pipe_q <= read_pipe_issued;
      read_frag_q <= read_frag_issued;
      read_reread_q <= read_reread_issued;
      ram_read_q <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    ram_raddr_q <= ram_raddr;
  end

  // re-read answer straight from the table
  assign reread_rsp_valid = read_reread_q;
  assign reread_rsp_desc  = ram_rdata;

  cro_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(OUT_DEPTH)
  ) u_pipe_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pipe_q || pipe_direct),
      .in_ready (pipe_out_in_ready),
      .in_data  (pipe_direct ? commit_desc : ram_rdata),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data (desc_data),
      .count    (pipe_out_count)
  );

  cro_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(OUT_DEPTH)
  ) u_frag_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_frag_q || frag_direct),
      .in_ready (frag_out_in_ready),
      .in_data  (frag_direct ? commit_desc : ram_rdata),
      .out_valid(frag_valid),
      .out_ready(frag_ready),
      .out_data (frag_data),
      .count    (frag_out_count)
  );

endmodule
