// =============================================================================
// chn_l1_stage.sv : level-1 group word and leaf lookup
// =============================================================================

module chn_l1_stage
  import chn_pkg::NH_W;
  import chn_pkg::POOL_ADDR_W;
  import chn_pkg::NODE_WORD_W;
  import chn_pkg::CODEWORD_W;
  import chn_pkg::OFFSET_W;
  import chn_pkg::GROUPS_PER_VRF;
  import chn_pkg::G1_INDEX_W;
  import chn_pkg::LEAVES_PER_WORD;
  import chn_pkg::LEAF_EMPTY;
  import chn_pkg::LEAF_ROUTE;
  import chn_pkg::code_word_t;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned LF1_WORDS  = 16384,
    parameter int unsigned ADDR_W     = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W      = chn_pkg::LEN_W,
    parameter int unsigned RAM_DATA_W = chn_pkg::RAM_DATA_W,
    parameter type         slot_t     = chn_pkg::slot_t,
    parameter type         level_t    = chn_pkg::level_t,
    parameter type         leaf_t     = chn_pkg::leaf_t,
    parameter type         ram_req_t  = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t  = chn_pkg::ram_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     init_done,
    input  slot_t    slot_s1,
    output level_t   level_out,
    input  ram_req_t merge_g1_req,
    output logic     g1_merge_pop,
    output ram_rsp_t g1_merge_rsp,
    input  ram_req_t merge_lf1_req,
    output logic     lf1_merge_pop,
    output ram_rsp_t lf1_merge_rsp
);

  typedef leaf_t [LEAVES_PER_WORD-1:0] leaf_word_t;

  localparam int unsigned G1_WORDS = NUM_VRF * GROUPS_PER_VRF;
  localparam int unsigned G1_ADDR_W = $clog2(G1_WORDS);
  localparam int unsigned LF1_ADDR_W = $clog2(LF1_WORDS);
  localparam int unsigned LEAF_WORD_W = $bits(leaf_word_t);
  localparam int unsigned INDEX_W = POOL_ADDR_W + 2;
  localparam int unsigned COUNT_W = 5;

  // Group index, codeword select and bit select in the top 16 address bits
  localparam int unsigned CODE_LSB = ADDR_W - G1_INDEX_W - 2;
  localparam int unsigned BIT_LSB = ADDR_W - 16;

  // Single EMPTY interval at LF1 word 0
  localparam code_word_t G1_INIT_WORD = '{
      base: '0,
      offset: '{6'd1, 6'd1, 6'd1, 6'd0},
      codeword: '{16'h0000, 16'h0000, 16'h0000, 16'h0001}
  };

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                 init_busy;
  logic                 init_lf1_pending;
  logic [G1_ADDR_W-1:0] init_addr;
  logic                 init_last;

  assign init_last = (init_addr == G1_ADDR_W'(G1_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy        <= 1'b1;
      init_lf1_pending <= 1'b1;
      init_addr        <= '0;
      init_done        <= 1'b0;
    end else begin
      init_lf1_pending <= 1'b0;
      if (init_busy) begin
        init_addr <= init_addr + 1'b1;
        if (init_last) begin
          init_busy <= 1'b0;
          init_done <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================

  slot_t slot_s2;
  slot_t slot_s3;
  slot_t slot_s4;
  slot_t slot_s5;
  slot_t slot_s6;
  slot_t slot_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2 <= '0;
      slot_s3 <= '0;
      slot_s4 <= '0;
      slot_s5 <= '0;
      slot_s6 <= '0;
      slot_s7 <= '0;
    end else begin
      slot_s2 <= slot_s1;
      slot_s3 <= slot_s2;
      slot_s4 <= slot_s3;
      slot_s5 <= slot_s4;
      slot_s6 <= slot_s5;
      slot_s7 <= slot_s6;
    end
  end

  // ===========================================================================
  // Cycle 1: G1 address
  // ===========================================================================

  logic                   g1_req_en;
  logic                   g1_req_write;
  logic [  G1_ADDR_W-1:0] g1_req_addr;
  logic [NODE_WORD_W-1:0] g1_req_wdata;
  logic [NODE_WORD_W-1:0] g1_rdata_s3;

  always_comb begin
    g1_req_en    = slot_s1.valid;
    g1_req_write = 1'b0;
    g1_req_addr  = G1_ADDR_W'({slot_s1.vrf, slot_s1.addr[ADDR_W-1-:G1_INDEX_W]});
    g1_req_wdata = merge_g1_req.wdata[NODE_WORD_W-1:0];
    if (init_busy) begin
      g1_req_en    = 1'b1;
      g1_req_write = 1'b1;
      g1_req_addr  = init_addr;
      g1_req_wdata = G1_INIT_WORD;
    end else if (slot_s1.token) begin
      g1_req_en    = merge_g1_req.valid;
      g1_req_write = merge_g1_req.write;
      g1_req_addr  = G1_ADDR_W'(merge_g1_req.addr);
    end
  end

  assign g1_merge_pop = slot_s1.token && merge_g1_req.valid;

  chn_trie_ram #(
      .DEPTH(G1_WORDS),
      .WIDTH(NODE_WORD_W)
  ) u_g1_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_en         (g1_req_en),
      .req_write      (g1_req_write),
      .req_addr       (g1_req_addr),
      .req_wdata      (g1_req_wdata),
      .rsp_rdata      (g1_rdata_s3),
      .merge_read     (g1_merge_pop && !merge_g1_req.write),
      .merge_rsp_valid(g1_merge_rsp.valid)
  );

  assign g1_merge_rsp.rdata = RAM_DATA_W'(g1_rdata_s3);

  // ===========================================================================
  // Cycle 3: codeword select and popcount
  // ===========================================================================

  code_word_t                   g1_word_s3;
  logic       [            1:0] code_select_s3;
  logic       [            3:0] bit_select_s3;
  logic       [ CODEWORD_W-1:0] code_masked_s3;
  logic       [    COUNT_W-1:0] popcount_s3;
  logic       [    COUNT_W-1:0] popcount_s4;
  logic       [   OFFSET_W-1:0] offset_s4;
  logic       [POOL_ADDR_W-1:0] base_s4;

  assign g1_word_s3     = code_word_t'(g1_rdata_s3);
  assign code_select_s3 = slot_s3.addr[CODE_LSB+:2];
  assign bit_select_s3  = slot_s3.addr[BIT_LSB+:4];
  assign code_masked_s3 = g1_word_s3.codeword[code_select_s3] & ({CODEWORD_W{1'b1}} >> (4'd15 - bit_select_s3));

  chn_popcount16 u_popcount (
      .bits (code_masked_s3),
      .count(popcount_s3)
  );

  always_ff @(posedge clk) begin
    if (slot_s3.valid) begin
      popcount_s4 <= popcount_s3;
      offset_s4   <= g1_word_s3.offset[code_select_s3];
      base_s4     <= g1_word_s3.base;
    end
  end

  // ===========================================================================
  // Cycle 4: leaf index
  // ===========================================================================

  logic [INDEX_W-1:0] index_s5;

  always_ff @(posedge clk) begin
    if (slot_s4.valid) begin
      index_s5 <= {base_s4, 2'b00} + INDEX_W'(offset_s4) + INDEX_W'(popcount_s4) - INDEX_W'(1);
    end
  end

  // ===========================================================================
  // Cycle 5: LF1 address
  // ===========================================================================

  logic                   lf1_req_en;
  logic                   lf1_req_write;
  logic [ LF1_ADDR_W-1:0] lf1_req_addr;
  logic [LEAF_WORD_W-1:0] lf1_req_wdata;
  logic [LEAF_WORD_W-1:0] lf1_rdata_s7;

  always_comb begin
    lf1_req_en    = slot_s5.valid;
    lf1_req_write = 1'b0;
    lf1_req_addr  = LF1_ADDR_W'(index_s5[INDEX_W-1:2]);
    lf1_req_wdata = merge_lf1_req.wdata[LEAF_WORD_W-1:0];
    if (init_lf1_pending) begin
      lf1_req_en    = 1'b1;
      lf1_req_write = 1'b1;
      lf1_req_addr  = '0;
      lf1_req_wdata = '0;
    end else if (slot_s5.token) begin
      lf1_req_en    = merge_lf1_req.valid;
      lf1_req_write = merge_lf1_req.write;
      lf1_req_addr  = LF1_ADDR_W'(merge_lf1_req.addr);
    end
  end

  assign lf1_merge_pop = slot_s5.token && merge_lf1_req.valid;

  chn_trie_ram #(
      .DEPTH(LF1_WORDS),
      .WIDTH(LEAF_WORD_W)
  ) u_lf1_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_en         (lf1_req_en),
      .req_write      (lf1_req_write),
      .req_addr       (lf1_req_addr),
      .req_wdata      (lf1_req_wdata),
      .rsp_rdata      (lf1_rdata_s7),
      .merge_read     (lf1_merge_pop && !merge_lf1_req.write),
      .merge_rsp_valid(lf1_merge_rsp.valid)
  );

  assign lf1_merge_rsp.rdata = RAM_DATA_W'(lf1_rdata_s7);

  // ===========================================================================
  // Cycle 7: leaf select and decode
  // ===========================================================================

  logic       [1:0] leaf_select_s6;
  logic       [1:0] leaf_select_s7;
  leaf_word_t       leaf_word_s7;
  leaf_t            leaf_s7;
  level_t           level_s7;

  always_ff @(posedge clk) begin
    if (slot_s5.valid) begin
      leaf_select_s6 <= index_s5[1:0];
    end
    if (slot_s6.valid) begin
      leaf_select_s7 <= leaf_select_s6;
    end
  end

  assign leaf_word_s7 = leaf_word_t'(lf1_rdata_s7);
  assign leaf_s7      = leaf_word_s7[leaf_select_s7];

  always_comb begin
    level_s7.slot = slot_s7;
    level_s7.best = '0;
    level_s7.next = '{kind: LEAF_EMPTY, data: '0};
    if (slot_s7.valid) begin
      if (leaf_s7.kind == LEAF_ROUTE) begin
        level_s7.best = '{valid: 1'b1, len: leaf_s7.data[NH_W+:LEN_W], nh: leaf_s7.data[NH_W-1:0]};
      end else if (leaf_s7.kind != LEAF_EMPTY) begin
        level_s7.next = leaf_s7;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_out <= '0;
    end else begin
      level_out <= level_s7;
    end
  end

  // ===========================================================================
  // Unused request bits
  // ===========================================================================

  logic unused_req_bits;

  assign unused_req_bits = ^{merge_g1_req.addr, merge_g1_req.wdata, merge_lf1_req.addr, merge_lf1_req.wdata};

endmodule
