module cro_tre_stat
  import cro_pkg::*;
  import cro_csr_pkg::*;
(
    cro_stat_if.sink parse[PORTS],
    cro_stat_if.sink flow,
    cro_stat_if.sink fcache,
    cro_stat_if.sink emit,
    cro_stat_if.sink frag,
    input logic [PORTS-1:0][1:0] axi_error,
    input logic [AGE_PULSES-1:0] age,
    cro_stat_if.source csr
);

  localparam int PARSE_FRAMES = 0;
  localparam int PARSE_BYTES = 1;
  localparam int PARSE_STALLS = 2;
  localparam int PARSE_REASON = 3;
  localparam int FLOW_CREATED = REASONS;
  localparam int FLOW_DELETED = REASONS + 1;
  localparam int FCACHE_HIT = 0;
  localparam int FCACHE_MISS = 1;
  localparam int EMIT_CUT_BYTES = 0;
  localparam int EMIT_DELIVERED_BYTES = 2;
  localparam int EMIT_GAP_BYTES = 8;
  localparam int FRAG_COUNTS = int'(STAT_FRAG_MALFORMED) - int'(STAT_FRAG_FRAGMENTS) + 1;

  logic [PORTS-1:0][PARSE_REASON+REASONS-1:0]       parse_inc;
  logic [PORTS-1:0][PARSE_REASON+REASONS-1:0][15:0] parse_amount;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign parse_inc[p]    = parse[p].inc;
    assign parse_amount[p] = parse[p].amount;
  end

  always_comb begin
    csr.inc    = '0;
    csr.amount = '0;

    // one count per packet from each parser and the pipeline
    for (int r = 0; r < REASONS; r++) begin
      csr.inc[STAT_REASON_BASE+r] = parse_inc[0][PARSE_REASON+r] || parse_inc[1][PARSE_REASON+r] ||
          flow.inc[r];
      csr.amount[STAT_REASON_BASE+r] = 16'(parse_inc[0][PARSE_REASON+r]) +
          16'(parse_inc[1][PARSE_REASON+r]) + 16'(flow.inc[r]);
    end

    // a datagram failing its checksum counts with the packets
    csr.inc[STAT_REASON_TCP_CHECKSUM] = csr.inc[STAT_REASON_TCP_CHECKSUM] ||
        frag.inc[cro_frag_pkg::FRAG_STAT_CHECKSUM];
    csr.amount[STAT_REASON_TCP_CHECKSUM] = csr.amount[STAT_REASON_TCP_CHECKSUM] +
        16'(frag.inc[cro_frag_pkg::FRAG_STAT_CHECKSUM]);

    // fragment reassembly
    for (int f = 0; f < FRAG_COUNTS; f++) begin
      csr.inc[int'(STAT_FRAG_FRAGMENTS)+f]    = frag.inc[f];
      csr.amount[int'(STAT_FRAG_FRAGMENTS)+f] = frag.amount[f];
    end

    // per port
    for (int p = 0; p < PORTS; p++) begin
      csr.inc[int'(STAT_RX_PACKETS0)+p]         = parse_inc[p][PARSE_FRAMES];
      csr.amount[int'(STAT_RX_PACKETS0)+p]      = parse_amount[p][PARSE_FRAMES];
      csr.inc[int'(STAT_RX_BYTES0)+p]           = parse_inc[p][PARSE_BYTES];
      csr.amount[int'(STAT_RX_BYTES0)+p]        = parse_amount[p][PARSE_BYTES];
      csr.inc[int'(STAT_BACKPRESSURE0)+p]       = parse_inc[p][PARSE_STALLS];
      csr.amount[int'(STAT_BACKPRESSURE0)+p]    = parse_amount[p][PARSE_STALLS];
      csr.inc[int'(STAT_CUT_BYTES0)+p]          = emit.inc[EMIT_CUT_BYTES+p];
      csr.amount[int'(STAT_CUT_BYTES0)+p]       = emit.amount[EMIT_CUT_BYTES+p];
      csr.inc[int'(STAT_DELIVERED_BYTES0)+p]    = emit.inc[EMIT_DELIVERED_BYTES+p];
      csr.amount[int'(STAT_DELIVERED_BYTES0)+p] = emit.amount[EMIT_DELIVERED_BYTES+p];
      csr.inc[int'(STAT_GAP_BYTES0)+p]          = emit.inc[EMIT_GAP_BYTES+p];
      csr.amount[int'(STAT_GAP_BYTES0)+p]       = emit.amount[EMIT_GAP_BYTES+p];
    end

    // dram responses with an error code
    for (int p = 0; p < PORTS; p++) begin
      csr.inc[int'(STAT_AXI_ERRORS0)+p]    = axi_error[p] != '0;
      csr.amount[int'(STAT_AXI_ERRORS0)+p] = 16'(axi_error[p]);
    end

    // lookup
    csr.inc[STAT_FCACHE_HITS]         = fcache.inc[FCACHE_HIT];
    csr.amount[STAT_FCACHE_HITS]      = fcache.amount[FCACHE_HIT];
    csr.inc[STAT_FCACHE_MISSES]       = fcache.inc[FCACHE_MISS];
    csr.amount[STAT_FCACHE_MISSES]    = fcache.amount[FCACHE_MISS];
    csr.inc[STAT_FLOWS_CREATED]       = flow.inc[FLOW_CREATED];
    csr.amount[STAT_FLOWS_CREATED]    = flow.amount[FLOW_CREATED];
    csr.inc[STAT_FLOWS_DELETED]       = flow.inc[FLOW_DELETED];
    csr.amount[STAT_FLOWS_DELETED]    = flow.amount[FLOW_DELETED];

    // sweep and pressure flush
    csr.inc[STAT_SWEEP_BUCKETS]       = age[AGE_BUCKET_READ];
    csr.amount[STAT_SWEEP_BUCKETS]    = 16'(age[AGE_BUCKET_READ]);
    csr.inc[STAT_AGE_PROBES]          = age[AGE_PROBE_SENT];
    csr.amount[STAT_AGE_PROBES]       = 16'(age[AGE_PROBE_SENT]);
    csr.inc[STAT_PRESSURE_FLUSHES]    = age[AGE_FLUSH_SENT];
    csr.amount[STAT_PRESSURE_FLUSHES] = 16'(age[AGE_FLUSH_SENT]);
  end

endmodule
