// =============================================================================
// chn_merge_decode.sv : interval heads and segment of a loaded node
// =============================================================================

module chn_merge_decode
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input  logic [    DENSE_WORDS-1:0][RAM_DATA_W-1:0] header_word,
    input  logic                                       header_group,
    input  logic                                       header_dense,
    output logic [CHUNK_POSITIONS-1:0]                 decoded_heads,
    output logic [    POS_COUNT_W-1:0]                 decoded_count,
    output logic [    POOL_ADDR_W-1:0]                 decoded_base,
    input  logic [         HEAD_W-1:0]                 path_position,
    output logic [    POOL_ADDR_W-1:0]                 path_addr,
    output logic [                1:0]                 path_lane
);

  code_word_t                     group_header;
  // verilator lint_off UNUSEDSIGNAL
  sparse_word_t                   sparse_header;
  // verilator lint_on UNUSEDSIGNAL
  code_word_t   [DENSE_WORDS-1:0] dense_header;

  assign group_header  = code_word_t'(header_word[0]);
  assign sparse_header = sparse_word_t'(header_word[0]);

  always_comb begin
    for (int unsigned k = 0; k < DENSE_WORDS; k++) begin
      dense_header[k] = code_word_t'(header_word[k]);
    end
  end

  // The leaf count follows from the last codeword, so no wide popcount is needed
  always_comb begin
    decoded_heads = '0;
    if (header_group) begin
      decoded_heads[GROUP_POSITIONS-1:0] = group_header.codeword;
      decoded_count = POS_COUNT_W'(group_header.offset[3]) + popcount16(group_header.codeword[3]);
      decoded_base = group_header.base;
    end else if (header_dense) begin
      for (int unsigned k = 0; k < DENSE_WORDS; k++) begin
        decoded_heads[64*k+:64] = dense_header[k].codeword;
      end
      decoded_count = POS_COUNT_W'({dense_header[3].base - dense_header[0].base, 2'b00}) +
                      POS_COUNT_W'(dense_header[3].offset[3]) + popcount16(dense_header[3].codeword[3]);
      decoded_base = dense_header[0].base;
    end else begin
      for (int unsigned k = 0; k < SPARSE_HEADS; k++) begin
        if (4'(k) < sparse_header.count) begin
          decoded_heads[sparse_header.head[k]] = 1'b1;
        end
      end
      decoded_count = POS_COUNT_W'(sparse_header.count);
      decoded_base  = sparse_header.base;
    end
  end

  // Leaf of one position, found as a lookup would
  localparam int unsigned INDEX_W = POOL_ADDR_W + 2;

  logic       [    INDEX_W-1:0] path_index;
  code_word_t                   path_code;
  logic       [            1:0] path_codeword;
  logic       [ CODEWORD_W-1:0] path_bits;
  logic       [POS_COUNT_W-1:0] path_heads;

  assign path_code     = header_group ? group_header : dense_header[path_position[7:6]];
  assign path_codeword = path_position[5:4];
  assign path_bits     = path_code.codeword[path_codeword] & ({CODEWORD_W{1'b1}} >> (4'd15 - path_position[3:0]));

  always_comb begin
    path_heads = '0;
    for (int unsigned k = 1; k < SPARSE_HEADS; k++) begin
      if ((4'(k) < sparse_header.count) && (sparse_header.head[k] <= path_position)) begin
        path_heads = path_heads + 1'b1;
      end
    end
    if (header_group || header_dense) begin
      path_index = {path_code.base, 2'b00} + INDEX_W'(path_code.offset[path_codeword]) +
          INDEX_W'(popcount16(path_bits)) - INDEX_W'(1);
    end else begin
      path_index = {sparse_header.base, 2'b00} + INDEX_W'(path_heads);
    end
  end

  assign path_addr = path_index[INDEX_W-1:2];
  assign path_lane = path_index[1:0];

  function automatic logic [POS_COUNT_W-1:0] popcount16(input logic [CODEWORD_W-1:0] bits);
    logic [POS_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned b = 0; b < CODEWORD_W; b++) begin
      total = total + POS_COUNT_W'(bits[b]);
    end
    return total;
  endfunction

endmodule
