module cro_fcache_decide
  import cro_pkg::*;
  import cro_fcache_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    valid,
    // bucket fields are read by the earlier stages only
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                     op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    create,
    input  logic                    handle_room,
    input  logic                    hit,
    input  way_t                    way,
    input  flow_record_t            record,
    input  home_t                   home,
    input  logic                    line_valid,
    input  logic                    dirty,
    input  logic                    victim_found,
    input  logic                    miss_hit,
    input  miss_state_e             miss_state,
    input  logic                    refusal_no_handle,
    input  logic                    wb_hit,
    input  logic         [WB_W-1:0] wb_index,
    input  flow_record_t            wb_record,
    input  logic                    wb_left,
    input  logic         [WB_W-1:0] wb_left_index,
    input  flow_record_t            fill_record,
    // to cro_tcpst and back to cro_flow
    output logic                    launch,
    output flow_record_t            launch_record,
    output lookup_e                 launch_status,
    output logic                    launch_line,
    output logic                    launch_fresh,
    output logic                    divert,
    // miss entries
    output logic                    alloc,
    output miss_state_e             alloc_state,
    output logic                    join_valid,
    output logic                    pop,
    input  logic                    pop_last,
    output logic                    installed,
    output logic                    install_failed,
    output logic                    install_write,
    output logic                    rehomed,
    // write-back buffer
    output logic                    wb_push,
    output flow_key_t               wb_push_key,
    output home_t                   wb_push_home,
    output flow_record_t            wb_push_record,
    output logic                    wb_drop,
    // line state
    output logic                    home_write,
    output way_t                    home_write_way,
    output home_t                   home_write_value,
    output logic                    line_update,
    output logic                    line_valid_new,
    output logic                    line_dirty_new,
    // rehome acknowledgement and pins
    output logic                    ack_valid,
    output logic                    ack_cached,
    output flow_record_t            ack_record,
    output logic                    pin_add,
    output logic                    pin_on_line,
    output logic         [     1:0] stat_inc
);

  logic         acked;
  logic         acked_cached;
  flow_record_t acked_record;
  logic         count_hit;
  logic         count_miss;

  typedef struct packed {
    lookup_e      status;
    logic         line;
    logic         fresh;
    flow_record_t record;
  } launch_t;

  // deleted record: recreate in its line or refuse
  function automatic launch_t deleted_record(logic allowed, logic room, flow_key_t key);
    launch_t result;
    result        = '0;
    result.status = allowed ? LOOKUP_REFUSED : LOOKUP_ABSENT;
    result.fresh  = allowed;
    if (allowed && room) begin
      result.status              = LOOKUP_CREATED;
      result.line                = 1'b1;
      result.record.fields.valid = 1'b1;
      result.record.fields.key   = key;
    end
    return result;
  endfunction

  always_comb begin
    launch = 1'b0;
    launch_record = record;
    launch_status = LOOKUP_FOUND;
    launch_line = 1'b0;
    divert = 1'b0;
    alloc = 1'b0;
    alloc_state = M_LOOKUP;
    launch_fresh = 1'b0;
    join_valid = 1'b0;
    pop = 1'b0;
    installed = 1'b0;
    install_failed = 1'b0;
    install_write = 1'b0;
    rehomed = 1'b0;
    wb_push = 1'b0;
    wb_push_key = record.fields.key;
    wb_push_home = home;
    wb_push_record = record;
    wb_drop = 1'b0;
    home_write = 1'b0;
    home_write_way = way;
    home_write_value = op.home_to;
    line_update = 1'b0;
    line_valid_new = 1'b0;
    line_dirty_new = 1'b0;
    acked = 1'b0;
    acked_cached = 1'b0;
    acked_record = record;
    pin_add = 1'b0;
    pin_on_line = 1'b1;
    count_hit = 1'b0;
    count_miss = 1'b0;
    if (valid) begin
      case (op.kind)
        OP_LOOKUP: begin
          if (op.replay) begin
            pop    = 1'b1;
            launch = 1'b1;
            launch_status = op.status;
            if ((op.status == LOOKUP_FOUND || op.status == LOOKUP_CREATED) &&
                !record.fields.valid) begin
              // the request ahead deleted the flow, so this one finds it absent
              {launch_status, launch_line, launch_fresh, launch_record} =
                  deleted_record(create, handle_room, op.key);
              // the last replay evicts a deleted line whose drop found it still replaying
              if (!launch_line && pop_last && hit && line_valid) begin
                wb_push     = dirty;
                line_update = 1'b1;
              end
            end else if (op.status == LOOKUP_FOUND || op.status == LOOKUP_CREATED) begin
              launch_line = 1'b1;
            end else begin
              launch_record = '0;
              launch_fresh  = op.status == LOOKUP_REFUSED && miss_hit && refusal_no_handle;
            end
          end else if (miss_hit) begin
            join_valid = 1'b1;
            divert     = 1'b1;
            count_miss = 1'b1;
          end else if (hit && record.fields.valid) begin
            launch      = 1'b1;
            launch_line = 1'b1;
            count_hit   = 1'b1;
          end else if (hit) begin
            launch = 1'b1;
            count_hit = 1'b1;
            {launch_status, launch_line, launch_fresh, launch_record} =
                deleted_record(create, handle_room, op.key);
          end else begin
            divert     = 1'b1;
            count_miss = 1'b1;
            alloc      = 1'b1;
            if (wb_hit && !(wb_left && wb_left_index == wb_index)) begin
              alloc_state = M_WBWAIT;
            end
          end
        end
        OP_INSTALL: begin
          if (!victim_found) begin
            install_failed = 1'b1;
          end else begin
            installed      = 1'b1;
            install_write  = 1'b1;
            wb_push        = line_valid && dirty;
            home_write     = 1'b1;
            line_update    = 1'b1;
            line_valid_new = 1'b1;
          end
        end
        OP_REHOME: begin
          acked = 1'b1;
          // a deleted record is refused and its slot freed by its own write-back
          if (hit) begin
            acked_cached = 1'b1;
            if (record.fields.valid) begin
              home_write = 1'b1;
              pin_add    = 1'b1;
            end
          end else if (wb_hit) begin
            acked_cached = 1'b1;
            acked_record = wb_record;
            wb_drop    = wb_record.fields.valid;
          end else if (miss_hit && miss_state == M_FILLED) begin
            acked_cached = 1'b1;
            acked_record = fill_record;
            rehomed      = 1'b1;
            pin_add      = 1'b1;
            pin_on_line  = 1'b0;
          end
        end
        OP_DROP: begin
          // a line in use or replaying keeps its slot until its own write-back or eviction
          if (victim_found && line_valid && !record.fields.valid) begin
            wb_push        = dirty;
            line_update    = 1'b1;
            line_valid_new = 1'b0;
          end
        end
        default: ;
      endcase
    end
  end


  // rehome acknowledgement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_valid <= 1'b0;
    end else begin
      ack_valid <= acked;
    end
  end

  always_ff @(posedge clk) begin
    if (acked) begin
      ack_cached <= acked_cached;
      ack_record <= acked_record;
    end
  end

  // statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc <= {count_miss, count_hit} & {2{op.counted}};
    end
  end

endmodule
