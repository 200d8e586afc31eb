// =============================================================================
// chn_chunk_stage.sv : level-2 or level-3 chunk and leaf lookup
// =============================================================================

module chn_chunk_stage
  import chn_pkg::NH_W;
  import chn_pkg::POOL_ADDR_W;
  import chn_pkg::NODE_WORD_W;
  import chn_pkg::CODEWORD_W;
  import chn_pkg::OFFSET_W;
  import chn_pkg::SPARSE_HEADS;
  import chn_pkg::LEAVES_PER_WORD;
  import chn_pkg::LEAF_EMPTY;
  import chn_pkg::LEAF_ROUTE;
  import chn_pkg::LEAF_SPARSE_PTR;
  import chn_pkg::LEAF_DENSE_PTR;
  import chn_pkg::leaf_type_e;
  import chn_pkg::code_word_t;
  import chn_pkg::sparse_word_t;
#(
    parameter int unsigned LEVEL       = 2,
    parameter int unsigned CHUNK_WORDS = 16384,
    parameter int unsigned LEAF_WORDS  = 32768,
    parameter int unsigned LAST_LEVEL  = 3,
    parameter int unsigned ADDR_W      = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W       = chn_pkg::LEN_W,
    parameter int unsigned RAM_DATA_W  = chn_pkg::RAM_DATA_W,
    parameter int unsigned STAGE_W     = 0,
    parameter int unsigned PATH_W      = 0,
    parameter type         level_t     = chn_pkg::level_t,
    parameter type         route_t     = chn_pkg::route_t,
    // Cover kept per chunk, the best route in its low bits
    parameter type         cover_t     = route_t,
    parameter type         leaf_t      = chn_pkg::leaf_t,
    parameter type         ram_req_t   = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t   = chn_pkg::ram_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  level_t   level_in,
    output level_t   level_out,
    input  ram_req_t merge_chunk_req,
    output logic     chunk_merge_pop,
    output ram_rsp_t chunk_merge_rsp,
    input  ram_req_t merge_cover_req,
    output logic     cover_merge_pop,
    output ram_rsp_t cover_merge_rsp,
    input  ram_req_t merge_leaf_req,
    output logic     leaf_merge_pop,
    output ram_rsp_t leaf_merge_rsp
);

  typedef leaf_t [LEAVES_PER_WORD-1:0] leaf_word_t;

  localparam int unsigned CHUNK_ADDR_W = $clog2(CHUNK_WORDS);
  localparam int unsigned LEAF_ADDR_W = $clog2(LEAF_WORDS);
  localparam int unsigned LEAF_WORD_W = $bits(leaf_word_t);
  localparam int unsigned LEAF_DATA_W = $bits(leaf_t) - $bits(leaf_type_e);
  localparam int unsigned ROUTE_W = $bits(route_t);
  localparam int unsigned COVER_DATA_W = $bits(cover_t);
  localparam int unsigned INDEX_W = POOL_ADDR_W + 2;
  localparam int unsigned COUNT_W = 5;

  // Byte LEVEL of the address is the key. With path compression (PATH_W
  // nonzero) the cover RAM also keeps the bytes above the key, which the
  // merge engine writes left-aligned in a PATH_W-bit field above the cover.
  localparam int unsigned KEY_LSB = ADDR_W - 8 * (LEVEL + 1);
  localparam int unsigned PATH_BITS = (PATH_W != 0) ? 8 * LEVEL : 0;
  localparam int unsigned COVER_W = COVER_DATA_W + PATH_BITS;
  localparam bit LAST = (LEVEL == LAST_LEVEL);

  // ===========================================================================
  // Slot and best-route pipeline
  // ===========================================================================

  // Suffix tN marks the lookup N cycles after level_in
  level_t level_t1;
  level_t level_t2;
  level_t level_t3;
  level_t level_t4;
  level_t level_t5;
  level_t level_t6;
  logic   walk_t0;
  logic   walk_t1;
  logic   walk_t2;
  logic   walk_t3;
  logic   walk_t4;
  logic   walk_t5;
  logic   walk_t6;
  logic   dense_t0;
  logic   dense_t1;
  logic   dense_t2;
  logic   dense_t3;
  route_t best_t2;
  logic   target_t0;

  // A pointer that names its stage sends every other lookup through
  if (STAGE_W != 0) begin : g_stage_target
    assign target_t0 = (level_in.next.data[LEAF_DATA_W-1-:STAGE_W] == STAGE_W'(LEVEL));
  end else begin : g_next_target
    assign target_t0 = 1'b1;
  end

  assign walk_t0  = level_in.slot.valid && (level_in.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR}) && target_t0;
  assign dense_t0 = (level_in.next.kind == LEAF_DENSE_PTR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_t1 <= '0;
      level_t2 <= '0;
      level_t3 <= '0;
      level_t4 <= '0;
      level_t5 <= '0;
      level_t6 <= '0;
      walk_t1  <= 1'b0;
      walk_t2  <= 1'b0;
      walk_t3  <= 1'b0;
      walk_t4  <= 1'b0;
      walk_t5  <= 1'b0;
      walk_t6  <= 1'b0;
    end else begin
      level_t1 <= level_in;
      level_t2 <= level_t1;
      level_t3 <= '{slot: level_t2.slot, best: best_t2, next: level_t2.next};
      level_t4 <= level_t3;
      level_t5 <= level_t4;
      level_t6 <= level_t5;
      walk_t1  <= walk_t0;
      walk_t2  <= walk_t1;
      walk_t3  <= walk_t2;
      walk_t4  <= walk_t3;
      walk_t5  <= walk_t4;
      walk_t6  <= walk_t5;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_t0) begin
      dense_t1 <= dense_t0;
    end
    if (walk_t1) begin
      dense_t2 <= dense_t1;
    end
  end

  // ===========================================================================
  // Cycle t0: chunk and cover addresses
  // ===========================================================================

  logic [             1:0] dense_word_t0;
  logic [CHUNK_ADDR_W-1:0] pointer_t0;
  logic [CHUNK_ADDR_W-1:0] chunk_word_t0;
  logic                    token_t0;

  assign dense_word_t0 = level_in.slot.addr[KEY_LSB+6+:2];
  assign pointer_t0 = CHUNK_ADDR_W'(level_in.next.data);
  assign token_t0 = level_in.slot.token;

  // Dense chunks are 4-word aligned, so the word select needs no adder
  assign chunk_word_t0 = dense_t0 ? {pointer_t0[CHUNK_ADDR_W-1:2], dense_word_t0} : pointer_t0;

  logic                    chunk_req_en;
  logic                    chunk_req_write;
  logic [CHUNK_ADDR_W-1:0] chunk_req_addr;
  logic [ NODE_WORD_W-1:0] chunk_rdata_t2;
  logic                    cover_req_en;
  logic                    cover_req_write;
  logic [CHUNK_ADDR_W-1:0] cover_req_addr;
  logic [     COVER_W-1:0] cover_req_wdata;
  logic [     COVER_W-1:0] cover_rdata_t2;

  always_comb begin
    chunk_req_en    = walk_t0;
    chunk_req_write = 1'b0;
    chunk_req_addr  = chunk_word_t0;
    cover_req_en    = walk_t0;
    cover_req_write = 1'b0;
    cover_req_addr  = pointer_t0;
    if (token_t0) begin
      chunk_req_en    = merge_chunk_req.valid;
      chunk_req_write = merge_chunk_req.write;
      chunk_req_addr  = CHUNK_ADDR_W'(merge_chunk_req.addr);
      cover_req_en    = merge_cover_req.valid;
      cover_req_write = merge_cover_req.write;
      cover_req_addr  = CHUNK_ADDR_W'(merge_cover_req.addr);
    end
  end

  assign chunk_merge_pop = token_t0 && merge_chunk_req.valid;
  assign cover_merge_pop = token_t0 && merge_cover_req.valid;

  chn_trie_ram #(
      .DEPTH(CHUNK_WORDS),
      .WIDTH(NODE_WORD_W)
  ) u_chunk_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_en         (chunk_req_en),
      .req_write      (chunk_req_write),
      .req_addr       (chunk_req_addr),
      .req_wdata      (merge_chunk_req.wdata[NODE_WORD_W-1:0]),
      .rsp_rdata      (chunk_rdata_t2),
      .merge_read     (chunk_merge_pop && !merge_chunk_req.write),
      .merge_rsp_valid(chunk_merge_rsp.valid)
  );

  chn_trie_ram #(
      .DEPTH(CHUNK_WORDS),
      .WIDTH(COVER_W)
  ) u_cover_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_en         (cover_req_en),
      .req_write      (cover_req_write),
      .req_addr       (cover_req_addr),
      .req_wdata      (cover_req_wdata),
      .rsp_rdata      (cover_rdata_t2),
      .merge_read     (cover_merge_pop && !merge_cover_req.write),
      .merge_rsp_valid(cover_merge_rsp.valid)
  );

  assign chunk_merge_rsp.rdata = RAM_DATA_W'(chunk_rdata_t2);

  // ===========================================================================
  // Cycle t2: head search or dense popcount, cover
  // ===========================================================================

  logic         [             7:0] key_t2;
  sparse_word_t                    sparse_word_t2;
  code_word_t                      dense_word_t2;
  route_t                          cover_t2;
  logic         [SPARSE_HEADS-1:0] head_passed_t2;
  logic         [             3:0] interval_t2;
  logic         [  CODEWORD_W-1:0] code_masked_t2;
  logic         [     COUNT_W-1:0] popcount_t2;
  logic                            unused_head_count;

  assign key_t2         = level_t2.slot.addr[KEY_LSB+:8];
  assign sparse_word_t2 = sparse_word_t'(chunk_rdata_t2);
  assign dense_word_t2  = code_word_t'(chunk_rdata_t2);
  assign cover_t2       = route_t'(cover_rdata_t2[ROUTE_W-1:0]);

  // Head 0 is always zero and never counted
  always_comb begin
    head_passed_t2 = '0;
    for (int unsigned head = 1; head < SPARSE_HEADS; head++) begin
      head_passed_t2[head] = (4'(head) < sparse_word_t2.count) && (sparse_word_t2.head[head] <= key_t2);
    end
  end

  chn_popcount16 u_head_count (
      .bits ({8'h00, head_passed_t2}),
      .count({unused_head_count, interval_t2})
  );

  assign code_masked_t2 = dense_word_t2.codeword[key_t2[5:4]] & ({CODEWORD_W{1'b1}} >> (4'd15 - key_t2[3:0]));

  chn_popcount16 u_code_count (
      .bits (code_masked_t2),
      .count(popcount_t2)
  );

  // The cover applies whether or not the path matches
  always_comb begin
    best_t2 = level_t2.best;
    if (walk_t2 && cover_t2.valid) begin
      best_t2 = cover_t2;
    end
  end

  // Index terms
  logic [POOL_ADDR_W-1:0] base_t3;
  logic [   OFFSET_W-1:0] first_term_t3;
  logic [    COUNT_W-1:0] second_term_t3;

  always_ff @(posedge clk) begin
    if (walk_t2) begin
      dense_t3 <= dense_t2;
      if (dense_t2) begin
        base_t3        <= dense_word_t2.base;
        first_term_t3  <= dense_word_t2.offset[key_t2[5:4]];
        second_term_t3 <= popcount_t2;
      end else begin
        base_t3        <= sparse_word_t2.base;
        first_term_t3  <= OFFSET_W'(interval_t2);
        second_term_t3 <= '0;
      end
    end
  end

  // ===========================================================================
  // Path compression
  // ===========================================================================

  logic path_match_t4;
  logic path_match_t6;

  if (PATH_W != 0) begin : g_path
    localparam int unsigned PATH_PAD = PATH_W - PATH_BITS;

    logic [PATH_BITS-1:0] path_t2;
    logic                 path_match_t2;
    logic                 path_match_t3;
    logic                 path_match_t5;
    logic [   PATH_W-1:0] cover_read_path;

    // The cover RAM keeps only the path bits this stage compares
    assign cover_req_wdata = {
      merge_cover_req.wdata[COVER_DATA_W+PATH_W-1-:PATH_BITS], merge_cover_req.wdata[COVER_DATA_W-1:0]
    };

    // A cover read returns the full cover word with the uncompared path bits zero
    assign cover_read_path = PATH_W'(cover_rdata_t2[COVER_W-1:COVER_DATA_W]) << PATH_PAD;
    assign cover_merge_rsp.rdata = RAM_DATA_W'({cover_read_path, cover_rdata_t2[COVER_DATA_W-1:0]});

    assign path_t2 = cover_rdata_t2[COVER_W-1:COVER_DATA_W];
    assign path_match_t2 = (path_t2 == level_t2.slot.addr[ADDR_W-1-:PATH_BITS]);

    always_ff @(posedge clk) begin
      if (walk_t2) begin
        path_match_t3 <= path_match_t2;
      end
      if (walk_t3) begin
        path_match_t4 <= path_match_t3;
      end
      if (walk_t4) begin
        path_match_t5 <= path_match_t4;
      end
      if (walk_t5) begin
        path_match_t6 <= path_match_t5;
      end
    end
  end else begin : g_no_path
    assign cover_req_wdata       = merge_cover_req.wdata[COVER_DATA_W-1:0];
    assign cover_merge_rsp.rdata = RAM_DATA_W'(cover_rdata_t2);
    assign path_match_t4         = 1'b1;
    assign path_match_t6         = 1'b1;
  end

  // ===========================================================================
  // Cycle t3: leaf index
  // ===========================================================================

  logic [INDEX_W-1:0] index_t4;

  always_ff @(posedge clk) begin
    if (walk_t3) begin
      index_t4 <= {base_t3, 2'b00} + INDEX_W'(first_term_t3) + INDEX_W'(second_term_t3) - INDEX_W'(dense_t3);
    end
  end

  // ===========================================================================
  // Cycle t4: leaf address
  // ===========================================================================

  logic                   leaf_req_en;
  logic                   leaf_req_write;
  logic [LEAF_ADDR_W-1:0] leaf_req_addr;
  logic [LEAF_WORD_W-1:0] leaf_rdata_t6;
  logic                   token_t4;

  assign token_t4 = level_t4.slot.token;

  // A lookup that missed the path reads no leaf
  always_comb begin
    leaf_req_en    = walk_t4 && path_match_t4;
    leaf_req_write = 1'b0;
    leaf_req_addr  = LEAF_ADDR_W'(index_t4[INDEX_W-1:2]);
    if (token_t4) begin
      leaf_req_en    = merge_leaf_req.valid;
      leaf_req_write = merge_leaf_req.write;
      leaf_req_addr  = LEAF_ADDR_W'(merge_leaf_req.addr);
    end
  end

  assign leaf_merge_pop = token_t4 && merge_leaf_req.valid;

  chn_trie_ram #(
      .DEPTH(LEAF_WORDS),
      .WIDTH(LEAF_WORD_W)
  ) u_leaf_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_en         (leaf_req_en),
      .req_write      (leaf_req_write),
      .req_addr       (leaf_req_addr),
      .req_wdata      (merge_leaf_req.wdata[LEAF_WORD_W-1:0]),
      .rsp_rdata      (leaf_rdata_t6),
      .merge_read     (leaf_merge_pop && !merge_leaf_req.write),
      .merge_rsp_valid(leaf_merge_rsp.valid)
  );

  assign leaf_merge_rsp.rdata = RAM_DATA_W'(leaf_rdata_t6);

  // ===========================================================================
  // Cycle t6: leaf select and decode
  // ===========================================================================

  logic       [1:0] leaf_select_t5;
  logic       [1:0] leaf_select_t6;
  leaf_word_t       leaf_word_t6;
  leaf_t            leaf_t6;
  level_t           level_decoded_t6;

  always_ff @(posedge clk) begin
    if (walk_t4) begin
      leaf_select_t5 <= index_t4[1:0];
    end
    if (walk_t5) begin
      leaf_select_t6 <= leaf_select_t5;
    end
  end

  assign leaf_word_t6 = leaf_word_t'(leaf_rdata_t6);
  assign leaf_t6      = leaf_word_t6[leaf_select_t6];

  // A walked lookup leaves with no pointer unless the path matched and the
  // leaf points deeper. A pointer read at the last level is a table error and
  // is taken as EMPTY.
  always_comb begin
    level_decoded_t6 = level_t6;
    if (walk_t6) begin
      level_decoded_t6.next = '{kind: LEAF_EMPTY, data: '0};
      if (path_match_t6) begin
        if (leaf_t6.kind == LEAF_ROUTE) begin
          level_decoded_t6.best = '{valid: 1'b1, len: leaf_t6.data[NH_W+:LEN_W], nh: leaf_t6.data[NH_W-1:0]};
        end else if (!LAST && leaf_t6.kind != LEAF_EMPTY) begin
          level_decoded_t6.next = leaf_t6;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_out <= '0;
    end else begin
      level_out <= level_decoded_t6;
    end
  end

  // ===========================================================================
  // Unused request bits
  // ===========================================================================

  logic unused_req_bits;

  assign unused_req_bits = ^{
    level_in.next.data,
    merge_chunk_req.addr,
    merge_chunk_req.wdata,
    merge_cover_req.addr,
    merge_cover_req.wdata,
    merge_leaf_req.addr,
    merge_leaf_req.wdata,
    sparse_word_t2.reserved
  };

endmodule
