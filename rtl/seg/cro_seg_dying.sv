module cro_seg_dying
  import cro_pkg::*;
#(
    parameter int ENTRIES = 16
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic [1:0] add,
    input  logic     cancel,
    input  logic     release_valid,
    input  flow_id_t flow_id,
    output logic     room,
    output logic     handle_valid,
    input  logic     handle_ready,
    output flow_id_t handle_id
);

  localparam int INDEX_W = $clog2(ENTRIES);

  logic     [ENTRIES-1:0]      used;
  flow_id_t [ENTRIES-1:0]      owner;
  logic     [ENTRIES-1:0][2:0] arrays;
  logic     [ENTRIES-1:0]      match;
  logic                        found;
  logic     [INDEX_W-1:0]      found_index;
  logic     [INDEX_W-1:0]      free_index;
  logic                        last;
  logic                        gone;
  flow_id_t                    returned;

  always_comb begin
    found       = 1'b0;
    found_index = '0;
    free_index  = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      match[i] = used[i] && owner[i] == flow_id;
      if (match[i]) begin
        found       = 1'b1;
        found_index = INDEX_W'(unsigned'(i));
      end
      if (!used[i]) begin
        free_index = INDEX_W'(unsigned'(i));
      end
    end
  end

  // a flow leaves the table with its last dying array or stream end; a cancelled count returns
  // no handle
  assign last = release_valid && found && arrays[found_index] == 3'd1;
  assign gone = (release_valid || cancel) && found && arrays[found_index] == 3'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      if (add != '0) begin
        if (found) begin
          arrays[found_index] <= arrays[found_index] + 3'(add);
        end else begin
          used[free_index]   <= 1'b1;
          owner[free_index]  <= flow_id;
          arrays[free_index] <= 3'(add);
        end
      end else if ((release_valid || cancel) && found) begin
        arrays[found_index] <= arrays[found_index] - 1'b1;
        if (gone) begin
          used[found_index] <= 1'b0;
        end
      end
    end
  end

  // the handle goes back with the next generation
  assign returned = '{gen: flow_id.gen + gen_t'(1'b1), handle: flow_id.handle};

  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic       handle_in_ready;
  logic [3:0] handle_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  cro_fifo #(
      .WIDTH(FLOW_ID_W),
      .DEPTH(8)
  ) u_handles (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (last),
      .in_ready (handle_in_ready),
      .in_data  (returned),
      .out_valid(handle_valid),
      .out_ready(handle_ready),
      .out_data (handle_id),
      .count    (handle_count)
  );

  assign room = $countones(used) + 2 <= ENTRIES && handle_count < 4'd6;

endmodule
