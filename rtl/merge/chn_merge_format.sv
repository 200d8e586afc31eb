// =============================================================================
// chn_merge_format.sv : node words from the built interval heads
// =============================================================================

module chn_merge_format
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic [CHUNK_POSITIONS-1:0]                  build_heads_new,
    input logic [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_count_before,
    input logic [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_sparse_head,
    input logic [                3:0]                  build_sparse_count,
    input logic [    POOL_ADDR_W-1:0]                  segment_base,

    output code_word_t                     group_word,
    output sparse_word_t                   sparse_word,
    output code_word_t   [DENSE_WORDS-1:0] dense_word
);

  // Group word
  always_comb begin
    group_word          = '0;
    group_word.base     = segment_base;
    group_word.codeword = build_heads_new[GROUP_POSITIONS-1:0];
    for (int unsigned j = 0; j < 4; j++) begin
      group_word.offset[j] = OFFSET_W'(build_count_before[j]);
    end
  end

  // Sparse chunk word
  always_comb begin
    sparse_word       = '0;
    sparse_word.base  = segment_base;
    sparse_word.count = build_sparse_count;
    sparse_word.head  = build_sparse_head;
  end

  // Dense chunk words, each rebased to its first leaf
  always_comb begin
    for (int unsigned k = 0; k < DENSE_WORDS; k++) begin
      logic [POS_COUNT_W-1:0] first_leaf;
      first_leaf             = build_count_before[4*k];
      dense_word[k]          = '0;
      dense_word[k].base     = segment_base + POOL_ADDR_W'(first_leaf >> 2);
      dense_word[k].codeword = build_heads_new[64*k+:64];
      for (int unsigned j = 0; j < 4; j++) begin
        dense_word[k].offset[j] = OFFSET_W'(build_count_before[4*k+j] - first_leaf + POS_COUNT_W'(first_leaf[1:0]));
      end
    end
  end

endmodule
