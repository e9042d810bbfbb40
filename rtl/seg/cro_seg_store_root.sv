module cro_seg_store_root
  import cro_pkg::*;
  import cro_seg_store_pkg::*;
(
    input  logic              clk,
    input  node_data_t        root_data,
    input  seq_t              seq,
    input  logic              scan,
    input  logic              group,
    output logic              found,
    output leaf_entry_index_t best
);

  typedef root_entry_t [NODE_WORDS-1:0] root_words_t;

  root_words_t                                                    root_words;
  logic              [ NODE_WORDS-1:0]                            near;
  logic              [LEAF_SPAN_W-1:0]                            distance      [NODE_WORDS];
  logic              [            3:0]                            group_near;
  leaf_entry_index_t                                              group_index   [         4];
  logic              [LEAF_SPAN_W-1:0]                            group_distance[         4];
  logic              [            3:0][7:0][3:0]                  pair_near;
  leaf_entry_index_t [            3:0][7:0][3:0]                  pair_index;
  logic              [            3:0][7:0][3:0][LEAF_SPAN_W-1:0] pair_distance;

  assign root_words = root_words_t'(root_data);

  // Root entries are unsorted, so the leaf under a byte is the one with the greatest start at or
  // before it. A leaf spans less than 2^13 bytes, so only entries closer than that take part.
  always_ff @(posedge clk) begin
    if (scan) begin
      near[0]     <= 1'b0;
      distance[0] <= '0;
      for (int i = 1; i <= ROOT_ENTRIES; i++) begin
        distance[i] <= LEAF_SPAN_W'(seq - root_words[i].start);
        near[i] <= LEAF_ENTRY_W'(unsigned'(i)) <= root_data[LEAF_ENTRY_W-1:0]
            && (seq - root_words[i].start) < seq_t'(unsigned'(1 << LEAF_SPAN_W));
      end
    end
  end

  // nearest of each group of eight, by a tree of three levels
  always_comb begin
    pair_near     = '0;
    pair_index    = '0;
    pair_distance = '0;
    for (int i = 0; i < NODE_WORDS; i++) begin
      pair_near[0][i%8][i/8]     = near[i];
      pair_index[0][i%8][i/8]    = LEAF_ENTRY_W'(unsigned'(i));
      pair_distance[0][i%8][i/8] = distance[i];
    end
    for (int level = 1; level <= 3; level++) begin
      for (int g = 0; g < 4; g++) begin
        for (int j = 0; j < (8 >> level); j++) begin
          if (pair_near[level-1][2*j+1][g] && (!pair_near[level-1][2*j][g]
              || pair_distance[level-1][2*j+1][g] < pair_distance[level-1][2*j][g])) begin
            pair_near[level][j][g]     = 1'b1;
            pair_index[level][j][g]    = pair_index[level-1][2*j+1][g];
            pair_distance[level][j][g] = pair_distance[level-1][2*j+1][g];
          end else begin
            pair_near[level][j][g]     = pair_near[level-1][2*j][g];
            pair_index[level][j][g]    = pair_index[level-1][2*j][g];
            pair_distance[level][j][g] = pair_distance[level-1][2*j][g];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group) begin
      for (int g = 0; g < 4; g++) begin
        group_near[g]     <= pair_near[3][0][g];
        group_index[g]    <= pair_index[3][0][g];
        group_distance[g] <= pair_distance[3][0][g];
      end
    end
  end

  // nearest of the four groups
  always_comb begin
    logic                                low_near;
    logic                                high_near;
    leaf_entry_index_t                   low_index;
    leaf_entry_index_t                   high_index;
    logic              [LEAF_SPAN_W-1:0] low_distance;
    logic              [LEAF_SPAN_W-1:0] high_distance;
    if (group_near[1] && (!group_near[0] || group_distance[1] < group_distance[0])) begin
      low_near     = 1'b1;
      low_index    = group_index[1];
      low_distance = group_distance[1];
    end else begin
      low_near     = group_near[0];
      low_index    = group_index[0];
      low_distance = group_distance[0];
    end
    if (group_near[3] && (!group_near[2] || group_distance[3] < group_distance[2])) begin
      high_near     = 1'b1;
      high_index    = group_index[3];
      high_distance = group_distance[3];
    end else begin
      high_near     = group_near[2];
      high_index    = group_index[2];
      high_distance = group_distance[2];
    end
    found = group_near != '0;
    best  = high_near && (!low_near || high_distance < low_distance) ? high_index : low_index;
  end

endmodule
