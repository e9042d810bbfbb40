module cro_csr_regs
  import cro_pkg::*;
  import cro_csr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           write_en,
    input  logic   [       CSR_ADDR_W-1:0] write_addr,
    input  logic   [       CSR_DATA_W-1:0] write_data,
    input  logic   [     CSR_DATA_W/8-1:0] write_strb,
    output logic                           write_error,
    input  logic                           read_en,
    input  logic   [       CSR_ADDR_W-1:0] read_addr,
    output logic   [       CSR_DATA_W-1:0] read_data,
    output logic                           read_error,
    output logic                           event_pop,
    input  logic                           table_ready,
    input  logic                           pressure,
    input  logic   [CSR_EVENT_COUNT_W-1:0] event_count,
    input  event_t                         event_popped,
    input  logic                           event_lost,
    output cfg_t                           cfg,
    output logic   [        CSR_INT_W-1:0] int_status,
    output logic   [        CSR_INT_W-1:0] int_mask,
    output logic                           irq
);

  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_RWS,
    ACCESS_WO,
    ACCESS_RC
  } access_e;

  typedef struct packed {
    access_e access;
    csr_word_t value;
  } word_t;

  localparam int KEY_WORDS = CSR_HASH_KEY_WORDS;
  localparam int DIGEST_WORDS = CSR_DIGEST_KEY_WORDS;
  localparam int PREFIX_WORDS = CSR_POLICY_PREFIX_WORDS;
  localparam int PREFIX_W = PREFIX_WORDS * CSR_DATA_W;
  localparam int ENTRY_W = $clog2(POLICY_ENTRIES);
  localparam int BASE_INDEX_W = $clog2(CSR_BASES);

  // register state
  logic enable;
  logic midstream;
  logic locked;
  logic scan_mode;
  logic [CSR_SCAN_REPLAY_LENGTH_W-1:0] replay_length;
  logic [CSR_INT_W-1:1] int_sticky;
  logic [CSR_TABLE_SIZE_W-1:0] table_size;
  logic [CSR_SEG_ARRAYS_W-1:0] seg_arrays;
  logic [CSR_POOL_BLOCKS_W-1:0] pool_blocks;
  logic [CSR_HANDLE_COUNT_W-1:0] handle_count;
  logic [CSR_NODE_COUNT_W-1:0] node_count;
  logic [CSR_BASES-1:0][CSR_BASE_LO_W-1:0] base_lo;
  logic [CSR_BASES-1:0][CSR_BASE_HI_W-1:0] base_hi;
  csr_word_t [KEY_WORDS-1:0] hash_key1;
  csr_word_t [KEY_WORDS-1:0] hash_key2;
  csr_word_t [KEY_WORDS-1:0] index_key;
  csr_word_t [DIGEST_WORDS-1:0] digest_key;
  csr_word_t tick_cycles;
  logic [CSR_TIMEOUT_W-1:0] idle_timeout;
  logic [CSR_TIMEOUT_W-1:0] half_open_timeout;
  logic [CSR_TIMEOUT_W-1:0] close_timeout;
  logic [CSR_TIMEOUT_W-1:0] frag_timeout;
  logic [CSR_SWEEP_INTERVAL_W-1:0] sweep_interval;
  logic [CSR_EMIT_QUANTUM_W-1:0] emit_quantum;
  logic [CSR_DIR_QUOTA_W-1:0] dir_quota;
  logic [CSR_WATERMARK_W-1:0] low_watermark;
  logic [CSR_WATERMARK_W-1:0] high_watermark;
  logic policy_default;
  csr_word_t [POLICY_ENTRIES-1:0][PREFIX_WORDS-1:0] policy_prefix;
  logic [POLICY_ENTRIES-1:0][CSR_POLICY_LENGTH_W-1:0] policy_length;
  logic [POLICY_ENTRIES-1:0] policy_last_wins;
  logic [POLICY_ENTRIES-1:0] policy_ipv6;
  logic [POLICY_ENTRIES-1:0] policy_valid;
  logic [CSR_EVENT_THRESHOLD_W-1:0] event_threshold;

  // address classes
  function automatic logic in_block(csr_addr_t addr, csr_addr_t base, int words);
    return (addr >= base) && (int'(addr) < int'(base) + 4 * words);
  endfunction

  function automatic csr_word_t apply_strobes(csr_word_t old, csr_word_t data,
                                              logic [CSR_DATA_W/8-1:0] strb);
    csr_word_t merged;
    for (int i = 0; i < CSR_DATA_W / 8; i++) begin
      merged[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  function automatic logic in_range(int value, int low, int high);
    return (value >= low) && (value <= high);
  endfunction

  logic event_level;

  assign event_level = event_count > CSR_EVENT_COUNT_W'(event_threshold);
  assign int_status  = {int_sticky, event_level};

  // access type and contents of a word
  function automatic word_t decode(csr_addr_t addr);
    word_t word;
    logic [CSR_ADDR_W-3:0] offset;
    logic [BASE_INDEX_W-1:0] base;
    logic [ENTRY_W-1:0] entry;
    int index;

    word.access = ACCESS_NONE;
    word.value = '0;
    base = BASE_INDEX_W'((addr - CSR_FLOW_TABLE_BASE_LO) >> 3);
    entry = addr[5+:ENTRY_W];
    offset = '0;
    index = 0;

    if (addr == CSR_ID) begin
      word.access = ACCESS_RO;
      word.value  = CSR_ID_RESET;
    end else if (addr == CSR_CTRL) begin
      word.access                        = ACCESS_RW;
      word.value[CSR_CTRL_ENABLE_LSB]    = enable;
      word.value[CSR_CTRL_MIDSTREAM_LSB] = midstream;
    end else if (addr == CSR_STATUS) begin
      word.access                         = ACCESS_RO;
      word.value[CSR_STATUS_READY_LSB]    = enable && table_ready;
      word.value[CSR_STATUS_CLEARING_LSB] = locked && !table_ready;
      word.value[CSR_STATUS_LOCKED_LSB]   = locked;
      word.value[CSR_STATUS_PRESSURE_LSB] = pressure;
    end else if (addr == CSR_SCAN) begin
      word.access = ACCESS_RW;
      word.value[CSR_SCAN_MODE_LSB] = scan_mode;
      word.value[CSR_SCAN_REPLAY_LENGTH_LSB+:CSR_SCAN_REPLAY_LENGTH_W] = replay_length;
    end else if (addr == CSR_INT_STATUS) begin
      word.access = ACCESS_RO;
      word.value[CSR_INT_W-1:0] = int_status;
    end else if (addr == CSR_INT_MASK) begin
      word.access = ACCESS_RW;
      word.value[CSR_INT_W-1:0] = int_mask;
    end else if (addr == CSR_INT_CLEAR) begin
      word.access = ACCESS_WO;
    end else if (addr == CSR_TABLE_SIZE) begin
      word.access = ACCESS_RWS;
      word.value[CSR_TABLE_SIZE_W-1:0] = table_size;
    end else if (addr == CSR_SEG_ARRAYS) begin
      word.access = ACCESS_RWS;
      word.value[CSR_SEG_ARRAYS_W-1:0] = seg_arrays;
    end else if (addr == CSR_POOL_BLOCKS) begin
      word.access = ACCESS_RWS;
      word.value[CSR_POOL_BLOCKS_W-1:0] = pool_blocks;
    end else if (addr == CSR_HANDLE_COUNT) begin
      word.access = ACCESS_RWS;
      word.value[CSR_HANDLE_COUNT_W-1:0] = handle_count;
    end else if (addr == CSR_NODE_COUNT) begin
      word.access = ACCESS_RWS;
      word.value[CSR_NODE_COUNT_W-1:0] = node_count;
    end else if (in_block(addr, CSR_FLOW_TABLE_BASE_LO, 2 * CSR_BASES)) begin
      word.access = ACCESS_RWS;
      if (addr[2]) begin
        word.value[CSR_BASE_HI_LSB+:CSR_BASE_HI_W] = base_hi[base];
      end else begin
        word.value[CSR_BASE_LO_LSB+:CSR_BASE_LO_W] = base_lo[base];
      end
    end else if (in_block(addr, CSR_HASH_KEY1, KEY_WORDS)) begin
      offset      = addr[CSR_ADDR_W-1:2] - CSR_HASH_KEY1[CSR_ADDR_W-1:2];
      index       = int'(offset);
      word.access = ACCESS_RWS;
      word.value  = hash_key1[index];
    end else if (in_block(addr, CSR_HASH_KEY2, KEY_WORDS)) begin
      offset      = addr[CSR_ADDR_W-1:2] - CSR_HASH_KEY2[CSR_ADDR_W-1:2];
      index       = int'(offset);
      word.access = ACCESS_RWS;
      word.value  = hash_key2[index];
    end else if (in_block(addr, CSR_INDEX_KEY, KEY_WORDS)) begin
      offset      = addr[CSR_ADDR_W-1:2] - CSR_INDEX_KEY[CSR_ADDR_W-1:2];
      index       = int'(offset);
      word.access = ACCESS_RWS;
      word.value  = index_key[index];
    end else if (in_block(addr, CSR_DIGEST_KEY, DIGEST_WORDS)) begin
      offset      = addr[CSR_ADDR_W-1:2] - CSR_DIGEST_KEY[CSR_ADDR_W-1:2];
      index       = int'(offset);
      word.access = ACCESS_RWS;
      word.value  = digest_key[index];
    end else if (addr == CSR_TICK_CYCLES) begin
      word.access = ACCESS_RW;
      word.value  = tick_cycles;
    end else if (addr == CSR_IDLE_TIMEOUT) begin
      word.access = ACCESS_RW;
      word.value[CSR_TIMEOUT_W-1:0] = idle_timeout;
    end else if (addr == CSR_HALF_OPEN_TIMEOUT) begin
      word.access = ACCESS_RW;
      word.value[CSR_TIMEOUT_W-1:0] = half_open_timeout;
    end else if (addr == CSR_CLOSE_TIMEOUT) begin
      word.access = ACCESS_RW;
      word.value[CSR_TIMEOUT_W-1:0] = close_timeout;
    end else if (addr == CSR_FRAG_TIMEOUT) begin
      word.access = ACCESS_RW;
      word.value[CSR_TIMEOUT_W-1:0] = frag_timeout;
    end else if (addr == CSR_SWEEP_INTERVAL) begin
      word.access = ACCESS_RW;
      word.value[CSR_SWEEP_INTERVAL_W-1:0] = sweep_interval;
    end else if (addr == CSR_EMIT_QUANTUM) begin
      word.access = ACCESS_RW;
      word.value[CSR_EMIT_QUANTUM_W-1:0] = emit_quantum;
    end else if (addr == CSR_DIR_QUOTA) begin
      word.access = ACCESS_RW;
      word.value[CSR_DIR_QUOTA_W-1:0] = dir_quota;
    end else if (addr == CSR_LOW_WATERMARK) begin
      word.access = ACCESS_RW;
      word.value[CSR_WATERMARK_W-1:0] = low_watermark;
    end else if (addr == CSR_HIGH_WATERMARK) begin
      word.access = ACCESS_RW;
      word.value[CSR_WATERMARK_W-1:0] = high_watermark;
    end else if (addr == CSR_POLICY_DEFAULT) begin
      word.access   = ACCESS_RW;
      word.value[0] = policy_default;
    end else if (in_block(addr, CSR_POLICY_TABLE, POLICY_ENTRIES * 8)) begin
      // the three words above CONTROL are reserved and read-only
      index = int'(addr[4:2]);
      if (index < PREFIX_WORDS) begin
        word.access = ACCESS_RW;
        word.value  = policy_prefix[entry][index];
      end else if (addr[4:0] == CSR_POLICY_CONTROL[4:0]) begin
        word.access = ACCESS_RW;
        word.value[CSR_POLICY_LENGTH_LSB+:CSR_POLICY_LENGTH_W] = policy_length[entry];
        word.value[CSR_POLICY_LAST_WINS_LSB] = policy_last_wins[entry];
        word.value[CSR_POLICY_IPV6_LSB] = policy_ipv6[entry];
        word.value[CSR_POLICY_VALID_LSB] = policy_valid[entry];
      end else begin
        word.access = ACCESS_RO;
      end
    end else if (addr == CSR_EVENT_POP) begin
      word.access = ACCESS_RC;
      if (event_count != '0) begin
        word.value[CSR_EVENT_POP_VALID_LSB] = 1'b1;
        word.value[CSR_EVENT_POP_COUNT_LSB+:CSR_EVENT_POP_COUNT_W] = event_count - 1'b1;
      end
    end else if (addr == CSR_EVENT_SEQ) begin
      word.access = ACCESS_RO;
      word.value  = event_popped.seq;
    end else if (addr == CSR_EVENT_FLOW) begin
      word.access = ACCESS_RO;
      word.value[CSR_EVENT_FLOW_HANDLE_LSB+:CSR_EVENT_FLOW_HANDLE_W] = event_popped.flow_id.handle;
      word.value[CSR_EVENT_FLOW_GEN_LSB+:CSR_EVENT_FLOW_GEN_W] = event_popped.flow_id.gen;
    end else if (addr == CSR_EVENT_INFO) begin
      word.access = ACCESS_RO;
      word.value[CSR_EVENT_DETAIL_LSB+:CSR_EVENT_DETAIL_W] = event_popped.detail;
      word.value[CSR_EVENT_DIR_LSB] = event_popped.dir;
      word.value[CSR_EVENT_KIND_LSB+:CSR_EVENT_KIND_W] = event_popped.kind;
    end else if (addr == CSR_EVENT_COUNT) begin
      word.access = ACCESS_RO;
      word.value[CSR_EVENT_COUNT_W-1:0] = event_count;
    end else if (addr == CSR_EVENT_THRESHOLD) begin
      word.access = ACCESS_RW;
      word.value[CSR_EVENT_THRESHOLD_W-1:0] = event_threshold;
    end else if (in_block(addr, CSR_STATS, 2 * STATS)) begin
      // counters answer reads themselves, so only writes see this
      word.access = ACCESS_RO;
    end
    return word;
  endfunction

  // range of the value after the strobes
  function automatic logic value_allowed(csr_addr_t addr, csr_word_t value);
    if (addr == CSR_SCAN) begin
      return in_range(
          int'(value[CSR_SCAN_REPLAY_LENGTH_LSB+:CSR_SCAN_REPLAY_LENGTH_W]),
          CSR_SCAN_REPLAY_LENGTH_MIN,
          CSR_SCAN_REPLAY_LENGTH_MAX
      );
    end
    if (addr == CSR_TABLE_SIZE) begin
      return in_range(int'(value[CSR_TABLE_SIZE_W-1:0]), CSR_TABLE_SIZE_MIN, CSR_TABLE_SIZE_MAX);
    end
    if (addr == CSR_SEG_ARRAYS) begin
      return in_range(int'(value[CSR_SEG_ARRAYS_W-1:0]), CSR_SEG_ARRAYS_MIN, CSR_SEG_ARRAYS_MAX);
    end
    if (addr == CSR_POOL_BLOCKS) begin
      return in_range(int'(value[CSR_POOL_BLOCKS_W-1:0]), CSR_POOL_BLOCKS_MIN, CSR_POOL_BLOCKS_MAX);
    end
    if (addr == CSR_HANDLE_COUNT) begin
      return
          in_range(int'(value[CSR_HANDLE_COUNT_W-1:0]), CSR_HANDLE_COUNT_MIN, CSR_HANDLE_COUNT_MAX);
    end
    if (addr == CSR_NODE_COUNT) begin
      return in_range(int'(value[CSR_NODE_COUNT_W-1:0]), CSR_NODE_COUNT_MIN, CSR_NODE_COUNT_MAX);
    end
    if (addr == CSR_EMIT_QUANTUM) begin
      return int'(value[CSR_EMIT_QUANTUM_W-1:0]) >= CSR_EMIT_QUANTUM_MIN;
    end
    if (addr == CSR_DIR_QUOTA) begin
      return in_range(int'(value[CSR_DIR_QUOTA_W-1:0]), CSR_DIR_QUOTA_MIN, CSR_DIR_QUOTA_MAX);
    end
    if (in_block(
            addr, CSR_POLICY_TABLE, POLICY_ENTRIES * 8
        ) && addr[4:0] == CSR_POLICY_CONTROL[4:0]) begin
      return int'(value[CSR_POLICY_LENGTH_LSB+:CSR_POLICY_LENGTH_W]) <= (value[CSR_POLICY_IPV6_LSB]
          ? CSR_POLICY_IPV6_LENGTH_MAX : CSR_POLICY_IPV4_LENGTH_MAX);
    end
    return 1'b1;
  endfunction

  // write check
  word_t write_word;
  csr_word_t write_value;
  logic write_allowed;
  logic write_commit;

  always_comb begin
    write_word  = decode(write_addr);
    write_value = apply_strobes(write_word.value, write_data, write_strb);
    case (write_word.access)
      ACCESS_RW: write_allowed = value_allowed(write_addr, write_value);
      ACCESS_RWS: write_allowed = !locked && value_allowed(write_addr, write_value);
      ACCESS_WO: write_allowed = 1'b1;
      ACCESS_NONE, ACCESS_RO, ACCESS_RC: write_allowed = 1'b0;
      default: write_allowed = 1'b0;
    endcase
  end

  assign write_error  = !write_allowed;
  assign write_commit = write_en && write_allowed;

  // read
  word_t read_word;

  assign read_word  = decode(read_addr);
  assign read_data  = (read_word.access == ACCESS_WO) ? '0 : read_word.value;
  assign read_error = read_word.access == ACCESS_NONE;
  assign event_pop  = read_en && (read_word.access == ACCESS_RC);

  // register writes
  csr_addr_t commit_addr;
  logic [BASE_INDEX_W-1:0] commit_base;
  logic [ENTRY_W-1:0] commit_entry;

  assign commit_addr  = write_addr;
  assign commit_base  = BASE_INDEX_W'((commit_addr - CSR_FLOW_TABLE_BASE_LO) >> 3);
  assign commit_entry = commit_addr[5+:ENTRY_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable            <= CSR_CTRL_RESET[CSR_CTRL_ENABLE_LSB];
      midstream         <= CSR_CTRL_RESET[CSR_CTRL_MIDSTREAM_LSB];
      locked            <= 1'b0;
      scan_mode         <= CSR_SCAN_RESET[CSR_SCAN_MODE_LSB];
      replay_length     <= CSR_SCAN_RESET[CSR_SCAN_REPLAY_LENGTH_LSB+:CSR_SCAN_REPLAY_LENGTH_W];
      int_mask          <= CSR_INT_MASK_RESET[CSR_INT_W-1:0];
      table_size        <= CSR_TABLE_SIZE_RESET[CSR_TABLE_SIZE_W-1:0];
      seg_arrays        <= CSR_SEG_ARRAYS_RESET[CSR_SEG_ARRAYS_W-1:0];
      pool_blocks       <= CSR_POOL_BLOCKS_RESET[CSR_POOL_BLOCKS_W-1:0];
      handle_count      <= CSR_HANDLE_COUNT_RESET[CSR_HANDLE_COUNT_W-1:0];
      node_count        <= CSR_NODE_COUNT_RESET[CSR_NODE_COUNT_W-1:0];
      base_lo           <= '0;
      base_hi           <= '0;
      hash_key1         <= '0;
      hash_key2         <= '0;
      index_key         <= '0;
      digest_key        <= '0;
      tick_cycles       <= CSR_TICK_CYCLES_RESET;
      idle_timeout      <= CSR_IDLE_TIMEOUT_RESET[CSR_TIMEOUT_W-1:0];
      half_open_timeout <= CSR_HALF_OPEN_TIMEOUT_RESET[CSR_TIMEOUT_W-1:0];
      close_timeout     <= CSR_CLOSE_TIMEOUT_RESET[CSR_TIMEOUT_W-1:0];
      frag_timeout      <= CSR_FRAG_TIMEOUT_RESET[CSR_TIMEOUT_W-1:0];
      sweep_interval    <= CSR_SWEEP_INTERVAL_RESET[CSR_SWEEP_INTERVAL_W-1:0];
      emit_quantum      <= CSR_EMIT_QUANTUM_RESET[CSR_EMIT_QUANTUM_W-1:0];
      dir_quota         <= CSR_DIR_QUOTA_RESET[CSR_DIR_QUOTA_W-1:0];
      low_watermark     <= CSR_LOW_WATERMARK_RESET[CSR_WATERMARK_W-1:0];
      high_watermark    <= CSR_HIGH_WATERMARK_RESET[CSR_WATERMARK_W-1:0];
      policy_default    <= CSR_POLICY_DEFAULT_RESET[0];
      policy_prefix     <= '0;
      policy_length     <= '0;
      policy_last_wins  <= '0;
      policy_ipv6       <= '0;
      policy_valid      <= '0;
      event_threshold   <= CSR_EVENT_THRESHOLD_RESET[CSR_EVENT_THRESHOLD_W-1:0];
    end else if (write_commit) begin
      if (commit_addr == CSR_CTRL) begin
        enable    <= write_value[CSR_CTRL_ENABLE_LSB];
        midstream <= write_value[CSR_CTRL_MIDSTREAM_LSB];
        if (write_value[CSR_CTRL_ENABLE_LSB]) begin
          locked <= 1'b1;
        end
      end
      if (commit_addr == CSR_SCAN) begin
        scan_mode     <= write_value[CSR_SCAN_MODE_LSB];
        replay_length <= write_value[CSR_SCAN_REPLAY_LENGTH_LSB+:CSR_SCAN_REPLAY_LENGTH_W];
      end
      if (commit_addr == CSR_INT_MASK) begin
        int_mask <= write_value[CSR_INT_W-1:0];
      end
      if (commit_addr == CSR_TABLE_SIZE) begin
        table_size <= write_value[CSR_TABLE_SIZE_W-1:0];
      end
      if (commit_addr == CSR_SEG_ARRAYS) begin
        seg_arrays <= write_value[CSR_SEG_ARRAYS_W-1:0];
      end
      if (commit_addr == CSR_POOL_BLOCKS) begin
        pool_blocks <= write_value[CSR_POOL_BLOCKS_W-1:0];
      end
      if (commit_addr == CSR_HANDLE_COUNT) begin
        handle_count <= write_value[CSR_HANDLE_COUNT_W-1:0];
      end
      if (commit_addr == CSR_NODE_COUNT) begin
        node_count <= write_value[CSR_NODE_COUNT_W-1:0];
      end
      if (in_block(commit_addr, CSR_FLOW_TABLE_BASE_LO, 2 * CSR_BASES)) begin
        if (commit_addr[2]) begin
          base_hi[commit_base] <= write_value[CSR_BASE_HI_LSB+:CSR_BASE_HI_W];
        end else begin
          base_lo[commit_base] <= write_value[CSR_BASE_LO_LSB+:CSR_BASE_LO_W];
        end
      end
      for (int k = 0; k < KEY_WORDS; k++) begin
        if (commit_addr == CSR_HASH_KEY1 + csr_addr_t'(4 * k)) begin
          hash_key1[k] <= write_value;
        end
        if (commit_addr == CSR_HASH_KEY2 + csr_addr_t'(4 * k)) begin
          hash_key2[k] <= write_value;
        end
        if (commit_addr == CSR_INDEX_KEY + csr_addr_t'(4 * k)) begin
          index_key[k] <= write_value;
        end
      end
      for (int k = 0; k < DIGEST_WORDS; k++) begin
        if (commit_addr == CSR_DIGEST_KEY + csr_addr_t'(4 * k)) begin
          digest_key[k] <= write_value;
        end
      end
      if (commit_addr == CSR_TICK_CYCLES) begin
        tick_cycles <= write_value;
      end
      if (commit_addr == CSR_IDLE_TIMEOUT) begin
        idle_timeout <= write_value[CSR_TIMEOUT_W-1:0];
      end
      if (commit_addr == CSR_HALF_OPEN_TIMEOUT) begin
        half_open_timeout <= write_value[CSR_TIMEOUT_W-1:0];
      end
      if (commit_addr == CSR_CLOSE_TIMEOUT) begin
        close_timeout <= write_value[CSR_TIMEOUT_W-1:0];
      end
      if (commit_addr == CSR_FRAG_TIMEOUT) begin
        frag_timeout <= write_value[CSR_TIMEOUT_W-1:0];
      end
      if (commit_addr == CSR_SWEEP_INTERVAL) begin
        sweep_interval <= write_value[CSR_SWEEP_INTERVAL_W-1:0];
      end
      if (commit_addr == CSR_EMIT_QUANTUM) begin
        emit_quantum <= write_value[CSR_EMIT_QUANTUM_W-1:0];
      end
      if (commit_addr == CSR_DIR_QUOTA) begin
        dir_quota <= write_value[CSR_DIR_QUOTA_W-1:0];
      end
      if (commit_addr == CSR_LOW_WATERMARK) begin
        low_watermark <= write_value[CSR_WATERMARK_W-1:0];
      end
      if (commit_addr == CSR_HIGH_WATERMARK) begin
        high_watermark <= write_value[CSR_WATERMARK_W-1:0];
      end
      if (commit_addr == CSR_POLICY_DEFAULT) begin
        policy_default <= write_value[0];
      end
      if (in_block(commit_addr, CSR_POLICY_TABLE, POLICY_ENTRIES * 8)) begin
        if (int'(commit_addr[4:2]) < PREFIX_WORDS) begin
          policy_prefix[commit_entry][commit_addr[3:2]] <= write_value;
        end else begin
          policy_length[commit_entry] <= write_value[CSR_POLICY_LENGTH_LSB+:CSR_POLICY_LENGTH_W];
          policy_last_wins[commit_entry] <= write_value[CSR_POLICY_LAST_WINS_LSB];
          policy_ipv6[commit_entry] <= write_value[CSR_POLICY_IPV6_LSB];
          policy_valid[commit_entry] <= write_value[CSR_POLICY_VALID_LSB];
        end
      end
      if (commit_addr == CSR_EVENT_THRESHOLD) begin
        event_threshold <= write_value[CSR_EVENT_THRESHOLD_W-1:0];
      end
    end
  end

  // interrupt sources
  logic table_ready_q;
  logic pressure_q;
  logic [CSR_INT_W-1:1] int_set;
  logic [CSR_INT_W-1:1] int_clear;
  logic int_clear_write;

  assign int_set[CSR_INT_OVERFLOW_LSB] = event_lost;
  assign int_set[CSR_INT_PRESSURE_LSB] = pressure && !pressure_q;
  assign int_set[CSR_INT_READY_LSB] = table_ready && !table_ready_q;
  assign int_clear_write = write_commit && (commit_addr == CSR_INT_CLEAR);
  assign int_clear = int_clear_write ? write_value[CSR_INT_W-1:1] : '0;

  // a source set while it is cleared stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_ready_q <= 1'b0;
      pressure_q    <= 1'b0;
      int_sticky    <= CSR_INT_STATUS_RESET[CSR_INT_W-1:1];
      irq           <= 1'b0;
    end else begin
      table_ready_q <= table_ready;
      pressure_q    <= pressure;
      int_sticky    <= (int_sticky & ~int_clear) | int_set;
      irq           <= |(int_status & ~int_mask);
    end
  end

  // configuration out
  function automatic mem_addr_t region_base(int index);
    return {base_hi[index], base_lo[index], CSR_BASE_LO_LSB'(0)};
  endfunction

  always_comb begin
    cfg                   = '0;
    cfg.enable            = enable;
    cfg.midstream_pickup  = midstream;
    cfg.replay_mode       = scan_mode;
    cfg.replay_length     = replay_length;
    cfg.bucket_log2       = table_size;
    cfg.seg_array_log2    = seg_arrays;
    cfg.pool_blocks       = pool_blocks;
    cfg.node_count        = node_count;
    cfg.handle_count      = handle_count;
    cfg.base_flow_table   = region_base(0);
    cfg.base_block_pool   = region_base(1);
    cfg.base_link_table   = region_base(2);
    cfg.base_block_stack  = region_base(3);
    cfg.base_seg_array    = region_base(4);
    cfg.base_seg_stack    = region_base(5);
    cfg.base_handle_stack = region_base(6);
    cfg.base_context      = region_base(7);
    cfg.base_frag         = region_base(8);
    cfg.base_node_stack   = region_base(9);
    cfg.hash_key1         = hash_key_t'(hash_key1);
    cfg.hash_key2         = hash_key_t'(hash_key2);
    cfg.hash_key_index    = hash_key_t'(index_key);
    cfg.digest_key        = digest_key_t'(digest_key);
    cfg.tick_cycles       = tick_cycles;
    cfg.idle_timeout      = time_t'(idle_timeout);
    cfg.half_open_timeout = time_t'(half_open_timeout);
    cfg.close_timeout     = time_t'(close_timeout);
    cfg.frag_timeout      = time_t'(frag_timeout);
    cfg.dir_quota_blocks  = dir_quota;
    cfg.low_watermark     = low_watermark;
    cfg.high_watermark    = high_watermark;
    cfg.sweep_interval    = sweep_interval;
    cfg.quantum_bytes     = emit_quantum;
    cfg.default_policy    = policy_e'(policy_default);
    for (int e = 0; e < POLICY_ENTRIES; e++) begin
      cfg.policy_table[e].valid      = policy_valid[e];
      cfg.policy_table[e].is_ipv6    = policy_ipv6[e];
      cfg.policy_table[e].prefix     = PREFIX_W'(policy_prefix[e]);
      cfg.policy_table[e].prefix_len = policy_length[e];
      cfg.policy_table[e].policy     = policy_e'(policy_last_wins[e]);
    end
    cfg.event_threshold = event_threshold;
  end

endmodule
