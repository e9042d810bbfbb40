module cro_flow_move
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mem_addr_t                            base,
    // chain found by the search, held until done
    input  logic                                 start,
    input  logic         [          CHAIN_W-1:0] depth,
    input  logic         [          STASH_W-1:0] slot,
    input  flow_key_t                            mover_key,
    input  fcache_set_t                          mover_set,
    input  bucket_t                              path_bucket      [CHAIN_MAX+1],
    input  logic         [            WAY_W-1:0] path_way         [CHAIN_MAX+1],
    input  fcache_set_t                          path_set         [  CHAIN_MAX],
    input  logic                                 key_write,
    input  logic         [$clog2(CHAIN_MAX)-1:0] key_index,
    input  flow_key_t                            key_data,
    output logic                                 idle,
    output logic                                 done,
    output logic                                 placed,
    // stash
    output logic                                 stash_read,
    output logic         [          STASH_W-1:0] stash_read_slot,
    input  flow_record_t                         stash_read_record,
    output logic                                 stash_free,
    output logic         [          STASH_W-1:0] stash_free_slot,
    // dram
    output logic                                 rd_valid,
    input  logic                                 rd_ready,
    output mem_addr_t                            rd_addr,
    output mem_tag_t                             rd_tag,
    input  logic                                 rsp_valid,
    input  logic                                 rsp_mine,
    input  mem_tag_t                             rsp_tag,
    input  flow_record_t                         rsp_record,
    output logic                                 wr_valid,
    input  logic                                 wr_ready,
    output mem_addr_t                            wr_addr,
    output flow_record_t                         wr_data,
    // cache
    output logic                                 rehome_valid,
    input  logic                                 rehome_ready,
    output flow_key_t                            rehome_key,
    output home_t                                rehome_from,
    output home_t                                rehome_to,
    output fcache_set_t                          rehome_set,
    input  logic                                 ack_valid,
    input  logic                                 ack_cached,
    input  flow_record_t                         ack_record,
    output logic                                 unpin_valid,
    output flow_key_t                            unpin_key
);

  localparam mem_tag_t TAG_VICTIM = 8'h83;
  localparam int PATH_W = $clog2(CHAIN_MAX);

  typedef enum logic [3:0] {
    M_IDLE,
    M_KEY,
    M_REHOME,
    M_ACK,
    M_REREAD,
    M_REREAD_WAIT,
    M_STASH_READ,
    M_STASH_DATA,
    M_WRITE,
    M_CLEAR,
    M_STASH_FREE,
    M_UNPIN_KEY,
    M_UNPIN
  } state_e;

  state_e                     state;
  state_e                     next;
  logic         [CHAIN_W-1:0] into;
  logic         [CHAIN_MAX:0] pinned;
  logic         [ PATH_W-1:0] path_key_index;
  flow_key_t                  path_key;
  flow_key_t                  move_key;
  flow_record_t               move_record;
  logic                       move_found;
  logic                       vacated;
  state_e                     gone;

  // keys of the victims on the chain
  assign path_key_index = PATH_W'(into - CHAIN_W'(1'b1));

  cro_ram_1r1w #(
      .WIDTH(FLOW_KEY_W),
      .DEPTH(CHAIN_MAX)
  ) u_path_keys (
      .clk  (clk),
      .we   (key_write),
      .waddr(key_index),
      .wdata(key_data),
      .re   (state == M_KEY || state == M_UNPIN_KEY),
      .raddr(path_key_index),
      .rdata(path_key)
  );

  // rehome of the record that moves into slot into
  assign move_key = (into == '0) ? mover_key : path_key;
  assign rehome_valid = state == M_REHOME;
  assign rehome_key = move_key;
  always_comb begin
    rehome_from = '0;
    rehome_to   = '0;
    rehome_set  = mover_set;
    if (into == '0) begin
      rehome_from.in_stash   = 1'b1;
      rehome_from.stash_slot = slot;
    end else begin
      rehome_from.bucket = path_bucket[into-1];
      rehome_from.way    = path_way[into-1];
      rehome_set         = path_set[into-1];
    end
    rehome_to.bucket = path_bucket[into];
    rehome_to.way    = path_way[into];
  end

  assign rd_valid = state == M_REREAD;
  assign rd_addr = record_addr(base, path_bucket[into-1], path_way[into-1]);
  assign rd_tag = TAG_VICTIM;

  assign stash_read = state == M_STASH_READ;
  assign stash_read_slot = slot;
  assign stash_free = state == M_STASH_FREE;
  assign stash_free_slot = slot;

  // a record that is gone leaves the slot the previous move vacated to be cleared
  assign vacated = into < depth;
  assign gone = vacated ? M_CLEAR : M_UNPIN_KEY;

  assign wr_valid = state == M_WRITE || state == M_CLEAR;
  assign wr_addr = record_addr(base, path_bucket[into], path_way[into]);
  assign wr_data = (state == M_WRITE) ? move_record : '0;

  assign unpin_valid = state == M_UNPIN && pinned[into];
  assign unpin_key = (into == '0) ? mover_key : path_key;

  assign idle = state == M_IDLE;
  assign done = state == M_UNPIN && into == depth;

  always_comb begin
    move_found = 1'b0;
    if (state == M_REREAD_WAIT) begin
      move_found = rsp_record.fields.valid && rsp_record.fields.key == move_key;
    end else if (state == M_STASH_DATA) begin
      move_found = stash_read_record.fields.valid && stash_read_record.fields.key == move_key;
    end
  end

  always_comb begin
    next = state;
    case (state)
      M_IDLE: begin
        if (start) begin
          next = M_KEY;
        end
      end
      M_KEY: next = M_REHOME;
      M_REHOME: begin
        if (rehome_ready) begin
          next = M_ACK;
        end
      end
      M_ACK: begin
        if (ack_valid) begin
          if (!ack_cached) begin
            next = (into == '0) ? M_STASH_READ : M_REREAD;
          end else begin
            next = ack_record.fields.valid ? M_WRITE : gone;
          end
        end
      end
      M_REREAD: begin
        if (rd_ready) begin
          next = M_REREAD_WAIT;
        end
      end
      M_REREAD_WAIT: begin
        if (rsp_valid && rsp_mine && rsp_tag == TAG_VICTIM) begin
          next = move_found ? M_WRITE : gone;
        end
      end
      M_STASH_READ: next = M_STASH_DATA;
      M_STASH_DATA: next = move_found ? M_WRITE : gone;
      M_WRITE: begin
        if (wr_ready) begin
          next = (into == '0) ? M_STASH_FREE : M_KEY;
        end
      end
      M_CLEAR: begin
        if (wr_ready) begin
          next = M_UNPIN_KEY;
        end
      end
      M_STASH_FREE: next = M_UNPIN_KEY;
      M_UNPIN_KEY: next = M_UNPIN;
      M_UNPIN: next = (into == depth) ? M_IDLE : M_UNPIN_KEY;
      default: next = M_IDLE;
    endcase
  end

  // moves run from the end of the chain down to the mover, the unpins from the mover up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= M_IDLE;
      into  <= '0;
    end else begin
      state <= next;
      if (state == M_IDLE && start) begin
        into <= depth;
      end else if (state == M_WRITE && next == M_KEY) begin
        into <= into - CHAIN_W'(1'b1);
      end else if (state == M_UNPIN && next == M_UNPIN_KEY) begin
        into <= into + CHAIN_W'(1'b1);
      end else if (next == M_UNPIN_KEY && state != M_UNPIN_KEY) begin
        into <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == M_IDLE) begin
      pinned <= '0;
      placed <= 1'b0;
    end
    if (state == M_STASH_FREE) begin
      placed <= 1'b1;
    end
    if (state == M_ACK && ack_valid && ack_cached) begin
      move_record  <= ack_record;
      pinned[into] <= ack_record.fields.valid;
    end
    if (state == M_REREAD_WAIT) begin
      move_record <= rsp_record;
    end
    if (state == M_STASH_DATA) begin
      move_record <= stash_read_record;
    end
  end

endmodule
