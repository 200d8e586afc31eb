// =============================================================================
// chn_lpm6_token_formal.sv : IPv6 chunk stage merge token proof harness
// =============================================================================

module chn_lpm6_token_formal
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
(
    input logic        clk,
    input l6_level_t   level_in,
    input l6_ram_req_t merge_chunk_req,
    input l6_ram_req_t merge_cover_req,
    input l6_ram_req_t merge_leaf_req
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Stage 7 of the IPv6 trie with pools of 16 pages, the smallest that the
  // engine builds. The leaf RAM is read four cycles after the chunk RAM.
  localparam int unsigned LEVEL = 7;
  localparam int unsigned CHUNK_WORDS = 16 << L6_TOP_CHUNK;
  localparam int unsigned LEAF_WORDS = 16 << L6_TOP_LEAF;
  localparam int unsigned LEAF_CYCLE = 4;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Chunk stage at the IPv6 widths
  // ===========================================================================

  l6_level_t   level_out;
  logic        chunk_pop;
  logic        cover_pop;
  logic        leaf_pop;
  l6_ram_rsp_t chunk_rsp;
  l6_ram_rsp_t cover_rsp;
  l6_ram_rsp_t leaf_rsp;

  chn_chunk_stage #(
      .LEVEL      (LEVEL),
      .CHUNK_WORDS(CHUNK_WORDS),
      .LEAF_WORDS (LEAF_WORDS),
      .LAST_LEVEL (L6_STAGES),
      .ADDR_W     (L6_ADDR_W),
      .LEN_W      (L6_LEN_W),
      .RAM_DATA_W (L6_RAM_DATA_W),
      .STAGE_W    (L6_STAGE_W),
      .PATH_W     (L6_PATH_W),
      .level_t    (l6_level_t),
      .route_t    (l6_route_t),
      .leaf_t     (l6_leaf_t),
      .ram_req_t  (l6_ram_req_t),
      .ram_rsp_t  (l6_ram_rsp_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .level_in       (level_in),
      .level_out      (level_out),
      .merge_chunk_req(merge_chunk_req),
      .chunk_merge_pop(chunk_pop),
      .chunk_merge_rsp(chunk_rsp),
      .merge_cover_req(merge_cover_req),
      .cover_merge_pop(cover_pop),
      .cover_merge_rsp(cover_rsp),
      .merge_leaf_req (merge_leaf_req),
      .leaf_merge_pop (leaf_pop),
      .leaf_merge_rsp (leaf_rsp)
  );

  // ===========================================================================
  // Tokens as they entered the stage
  // ===========================================================================

  logic [LEAF_CYCLE:1] token_q;
  logic                token_leaf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[LEAF_CYCLE-1:1], level_in.slot.token};
    end
  end

  assign token_leaf = token_q[LEAF_CYCLE];

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each RAM is written only in the cycle of a token, with the head of its
  // merge queue, which that token pops. A token pops a head it does not write
  // only to read it.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_chunk_ram.req_en && dut.u_chunk_ram.req_write) begin
        assert (level_in.slot.token && merge_chunk_req.valid && merge_chunk_req.write);
        assert (32'(dut.u_chunk_ram.req_addr) == 32'(merge_chunk_req.addr) % CHUNK_WORDS);
      end
      if (dut.u_cover_ram.req_en && dut.u_cover_ram.req_write) begin
        assert (level_in.slot.token && merge_cover_req.valid && merge_cover_req.write);
      end
      if (dut.u_leaf_ram.req_en && dut.u_leaf_ram.req_write) begin
        assert (token_leaf && merge_leaf_req.valid && merge_leaf_req.write);
        assert (32'(dut.u_leaf_ram.req_addr) == 32'(merge_leaf_req.addr) % LEAF_WORDS);
      end

      assert (chunk_pop == (level_in.slot.token && merge_chunk_req.valid));
      assert (cover_pop == (level_in.slot.token && merge_cover_req.valid));
      assert (leaf_pop == (token_leaf && merge_leaf_req.valid));

      // A popped request is performed in its slot
      if (chunk_pop) begin
        assert (dut.u_chunk_ram.req_en && dut.u_chunk_ram.req_write == merge_chunk_req.write);
      end
      if (cover_pop) begin
        assert (dut.u_cover_ram.req_en && dut.u_cover_ram.req_write == merge_cover_req.write);
      end
      if (leaf_pop) begin
        assert (dut.u_leaf_ram.req_en && dut.u_leaf_ram.req_write == merge_leaf_req.write);
      end
    end
  end

endmodule
