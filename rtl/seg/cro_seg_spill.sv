module cro_seg_spill
  import cro_pkg::*;
  import cro_seg_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic     clk,
    input  logic     rst_n,
    // arrays whose drain is ready, in order
    input  logic     push_valid,
    input  seg_ptr_t push_array,
    input  logic [4:0] owed,
    output logic     room,
    // the lane's on-chip list
    output logic     list_valid,
    output seg_ptr_t list_array,
    input  logic     list_room,
    // links through the segment arrays in dram
    output logic     req_valid,
    input  logic     req_ready,
    output seg_req_t req,
    input  logic     done_valid,
    input  seg_ptr_t done_next
);

  localparam int ENTER_DEPTH = 16;
  localparam int ENTER_COUNT_W = $clog2(ENTER_DEPTH + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_LINK,
    S_UNLINK,
    S_WAIT
  } state_e;

  logic                     enter_valid;
  logic                     enter_pop;
  seg_ptr_t                 enter_array;
  logic [ENTER_COUNT_W-1:0] enter_count;
  state_e                   state;
  logic                     linking;
  logic                     spilled;
  seg_ptr_t                 head;
  seg_ptr_t                 tail;
  logic [SEG_PTR_W:0]       count;
  logic                     move;
  logic                     refill_last;

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     enter_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(SEG_PTR_W),
      .DEPTH(ENTER_DEPTH)
  ) u_enter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (enter_ready),
      .in_data  (push_array),
      .out_valid(enter_valid),
      .out_ready(enter_pop),
      .out_data (enter_array),
      .count    (enter_count)
  );

  // room for every push owed, and two for the request taken
  assign room = 6'(enter_count) + 6'(owed) <= 6'(unsigned'(ENTER_DEPTH - 2));
  assign spilled = count != '0;

  // the on-chip list takes arrays directly while nothing is spilled
  assign move = state == S_IDLE && !spilled && enter_valid && list_room;
  assign refill_last = state == S_IDLE && count == (SEG_PTR_W + 1)'(1'b1) && list_room;

  always_comb begin
    list_valid = 1'b0;
    list_array = enter_array;
    if (move) begin
      list_valid = 1'b1;
    end else if (refill_last || (state == S_WAIT && !linking && done_valid)) begin
      list_valid = 1'b1;
      list_array = head;
    end
  end

  // an arriving array joins the spilled list behind its tail
  assign enter_pop = move || (state == S_IDLE && !spilled && enter_valid && !list_room) ||
      (state == S_WAIT && linking && done_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      count <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (refill_last) begin
            count <= '0;
          end else if (spilled && list_room) begin
            state <= S_UNLINK;
          end else if (enter_valid && !spilled && !list_room) begin
            count <= (SEG_PTR_W + 1)'(1'b1);
          end else if (enter_valid && spilled) begin
            state <= S_LINK;
          end
        end
        S_LINK, S_UNLINK: begin
          if (req_ready) begin
            state <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (done_valid) begin
            state <= S_IDLE;
            count <= linking ? count + 1'b1 : count - 1'b1;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_IDLE && enter_valid && !spilled && !list_room) begin
      head <= enter_array;
      tail <= enter_array;
    end
    if (state == S_IDLE) begin
      linking <= !(spilled && list_room);
    end
    if (state == S_WAIT && done_valid) begin
      if (linking) begin
        tail <= enter_array;
      end else begin
        head <= done_next;
      end
    end
  end

  always_comb begin
    req                 = '0;
    req.kind            = state == S_LINK ? REQ_LINK : REQ_UNLINK;
    req.array           = state == S_LINK ? tail : head;
    req.carry_seg_ptr   = enter_array;
    req.lane            = 1'(unsigned'(LANE));
  end

  assign req_valid = state == S_LINK || state == S_UNLINK;

endmodule
