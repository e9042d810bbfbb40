module cro_age_sweep
  import cro_pkg::*;
#(
    parameter int PROBE_DEPTH = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the sweep and timeout fields are read here
    input  cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                table_ready,
    input  time_t               now,
           cro_mem_rd_if.client rd,
           cro_req_if.source    probe,
    output logic                bucket_read,
    output logic                probe_sent
);

  localparam int READS = PROBE_DEPTH / BUCKET_WAYS;
  localparam int READ_W = $clog2(READS);
  localparam int CREDIT_W = $clog2(PROBE_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] BUCKET_CREDIT = CREDIT_W'(BUCKET_WAYS);

  typedef struct packed {
    logic      record_valid;
    flow_key_t key;
    flow_id_t  flow_id;
    time_t     age;
    time_t     timeout;
  } check_t;

  logic [15:0] wait_cycles;
  bucket_t bucket;
  bucket_t bucket_mask;
  logic [CREDIT_W-1:0] credit;
  logic [READ_W-1:0] tag;
  logic [READS-1:0] in_flight;
  logic [READS-1:0] in_flight_next;
  logic [READ_W-1:0] next_tag;
  logic running;
  logic start;
  logic held;
  logic issue;

  logic check_valid;
  check_t check;
  logic expired;
  logic probe_push;
  ctl_req_t probe_req;
  logic probe_out_valid;

  // credit keeps the fifo from overflowing, and its checker asserts that
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  logic probe_room;
  logic [$clog2(PROBE_DEPTH+1)-1:0] probe_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable

  // read pacing; a read once presented waits for its handshake even if the sweep is stopped
  assign running = cfg.enable && table_ready && cfg.sweep_interval != '0;
  assign start = running && wait_cycles >= cfg.sweep_interval && credit >= BUCKET_CREDIT &&
      !in_flight[tag];
  assign rd.req_valid = rst_n && (held || start);
  assign issue = rd.req_valid && rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= rd.req_valid && !rd.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    bucket_mask <= bucket_t'((1 << cfg.bucket_log2) - 1);
  end

  // the counter starts saturated, so the first read goes out as soon as the sweep may run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '1;
    end else if (issue) begin
      wait_cycles <= 16'd1;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 16'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket <= '0;
    end else if (issue) begin
      bucket <= bucket >= bucket_mask ? '0 : bucket + 1'b1;
    end
  end

  // the tag is the lowest one free, and it is held while a read waits for its handshake
  always_comb begin
    next_tag = '0;
    for (int i = READS - 1; i >= 0; i--) begin
      if (!in_flight_next[i]) begin
        next_tag = READ_W'(unsigned'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag <= '0;
    end else if (!rd.req_valid || issue) begin
      tag <= next_tag;
    end
  end

  assign rd.req_addr  = cfg.base_flow_table + MEM_ADDR_W'({bucket, 8'h00});
  assign rd.req_beats = mem_beats_t'(BUCKET_WAYS - 1);
  assign rd.req_tag   = mem_tag_t'(tag);

  always_comb begin
    in_flight_next = in_flight;
    for (int i = 0; i < READS; i++) begin
      if (issue && tag == READ_W'(unsigned'(i))) begin
        in_flight_next[i] = 1'b1;
      end else if (rd.rsp_valid && rd.rsp_last && rd.rsp_tag == mem_tag_t'(unsigned'(i))) begin
        in_flight_next[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight_next;
    end
  end

  // probe slots promised to reads in flight; a record that is not expired gives its slot back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(PROBE_DEPTH);
    end else begin
      credit <= credit - (issue ? BUCKET_CREDIT : '0) + CREDIT_W'(check_valid && !expired) +
          CREDIT_W'(probe.valid && probe.ready);
    end
  end

  // The DRAM copy can be older than the cached record and of another timeout class, since the
  // record cache writes back only on eviction. It is therefore compared with the shortest timeout
  // that is set, and cro_tcpst decides on the cached record.
  function automatic time_t shorter(time_t a, time_t b);
    if (a == '0 || (b != '0 && b < a)) begin
      return b;
    end
    return a;
  endfunction

  time_t open_shortest;
  time_t shortest;

  assign open_shortest = shorter(cfg.idle_timeout, cfg.half_open_timeout);

  always_ff @(posedge clk) begin
    shortest <= shorter(open_shortest, cfg.close_timeout);
  end

  // record age, where only the valid bit, key, flow id and last-seen time are needed
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    flow_fields_t fields;
    fields = flow_fields_t'(rd.rsp_data[RECORD_USED_W-1:0]);
    check.record_valid <= fields.valid;
    check.key <= fields.key;
    check.flow_id <= fields.flow_id;
    check.age <= now - fields.last_seen;
    check.timeout <= shortest;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= rd.rsp_valid;
    end
  end

  // a timeout of zero never expires
  assign expired = check.record_valid && check.timeout != '0 && check.age > check.timeout;
  assign probe_push = check_valid && expired;

  always_comb begin
    probe_req = '0;
    probe_req.source = SOURCE_AGE_PROBE;
    probe_req.key = check.key;
    probe_req.flow_id = check.flow_id;
  end

  cro_fifo #(
      .WIDTH($bits(ctl_req_t)),
      .DEPTH(PROBE_DEPTH)
  ) u_probes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (probe_push),
      .in_ready (probe_room),
      .in_data  (probe_req),
      .out_valid(probe_out_valid),
      .out_ready(probe.ready),
      .out_data (probe.req),
      .count    (probe_count)
  );

  assign probe.valid = rst_n && probe_out_valid;

  assign bucket_read = issue;
  assign probe_sent  = probe.valid && probe.ready;

endmodule
