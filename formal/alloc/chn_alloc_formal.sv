// =============================================================================
// chn_alloc_formal.sv : allocator proof harness on a small C2 pool
// =============================================================================

module chn_alloc_formal
  import chn_pkg::*;
#(
    parameter int unsigned WORDS = 16
) (
    input logic       clk,
    input logic       env_req_valid,
    input logic       env_req_vrf,
    input logic [1:0] env_req_class,
    input logic [1:0] env_req_mode,
    input logic       env_free_valid,
    input logic       env_free_vrf,
    input logic [1:0] env_free_class,
    input logic [3:0] env_free_addr
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ADDR_BITS = 4;
  localparam int unsigned TOP_CLASS = 2;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned AGE_CAP = 127;
  localparam int unsigned FAST_BOUND = 24;

  // A word freed this long ago has certainly reached the free lists
  localparam int unsigned SETTLED = 120;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Allocator with every pool but C2 idle
  // ===========================================================================

  logic                                                      init_done;
  logic                                                      charge_done;
  status_e                                                   charge_code;
  logic                                                      req_ready;
  alloc_req_t                                                req;
  logic                                                      rsp_valid;
  logic        [POOL_ADDR_W-1:0]                             rsp_addr;
  logic                                                      rsp_page;
  logic                                                      rsp_lent;
  logic        [  NUM_POOLS-1:0]                             lent;
  logic                                                      quiet;
  logic                                                      free_ready;
  free_req_t                                                 free_req;
  logic        [  ADDR_BITS-1:0]                             free_addr;
  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] vrf_owned;
  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] vrf_charged;
  pool_words_t                                               pool_free;
  pool_words_t                                               pool_live;
  pool_words_t                                               pool_charged;

  assign req.vrf             = VRF_W'(env_req_vrf);
  assign req.pool            = POOL_C2;
  assign req.size_class      = CLASS_W'(env_req_class);
  assign req.mode            = alloc_mode_e'(env_req_mode);
  assign free_req.vrf        = VRF_W'(env_free_vrf);
  assign free_req.pool       = POOL_C2;
  assign free_req.size_class = CLASS_W'(env_free_class);
  assign free_req.addr       = POOL_ADDR_W'(free_addr);

  chn_alloc #(
      .NUM_VRF  (2),
      .LF1_WORDS(64),
      .C2_WORDS (WORDS),
      .LF2_WORDS(128),
      .C3_WORDS (8),
      .LF3_WORDS(128)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .cfg_pool_min             ('0),
      .cfg_pool_max             ('1),
      .upd_alloc_charge_valid   (1'b0),
      .upd_alloc_charge_vrf     ('0),
      .upd_alloc_charge_len     ('0),
      .alloc_upd_charge_done    (charge_done),
      .alloc_upd_charge_code    (charge_code),
      .merge_alloc_release_valid(1'b0),
      .merge_alloc_release_vrf  ('0),
      .merge_alloc_release_pages('0),
      .merge_alloc_req_valid    (env_req_valid),
      .alloc_merge_req_ready    (req_ready),
      .merge_alloc_req          (req),
      .alloc_merge_rsp_valid    (rsp_valid),
      .alloc_merge_rsp_addr     (rsp_addr),
      .alloc_merge_rsp_page     (rsp_page),
      .alloc_merge_rsp_lent     (rsp_lent),
      .alloc_merge_lent         (lent),
      .alloc_merge_quiet        (quiet),
      .merge_alloc_credit_valid ('0),
      .merge_alloc_credit_vrf   ('0),
      .alloc_merge_credit       (),
      .merge_alloc_free_valid   (env_free_valid),
      .alloc_merge_free_ready   (free_ready),
      .merge_alloc_free         (free_req),
      .alloc_regs_vrf_live      (vrf_owned),
      .alloc_regs_vrf_charged   (vrf_charged),
      .alloc_regs_pool_free     (pool_free),
      .alloc_regs_pool_live     (pool_live),
      .alloc_regs_pool_charged  (pool_charged)
  );

  // ===========================================================================
  // Merge engine model: what it holds and what it freed when
  // ===========================================================================

  logic        [WORDS-1:0]            held;
  logic        [WORDS-1:0]            held_vrf;
  logic        [WORDS-1:0]            block_start;
  logic        [WORDS-1:0][      1:0] block_class;
  logic        [WORDS-1:0]            freed;
  logic        [WORDS-1:0][AGE_W-1:0] age;
  logic                               open_valid;
  logic                               open_vrf;
  logic        [      1:0]            open_class;
  logic                               open_covered;
  alloc_mode_e                        open_mode;
  logic                               lend_open;
  logic        [      1:0]            lend_page;
  logic                               lent_c2;
  logic                               lent_c2_q;
  logic        [AGE_W-1:0]            open_wait;
  logic                               req_fire;

  assign lent_c2 = lent[POOL_C2];
  logic             free_fire;
  logic [WORDS-1:0] rsp_mask;
  logic             lend_freed;

  assign req_fire  = env_req_valid && req_ready;
  assign free_fire = env_free_valid && free_ready;

  function automatic logic [WORDS-1:0] block_mask(input logic [ADDR_BITS-1:0] addr, input logic [1:0] size_class);
    logic [WORDS-1:0] mask;
    mask = '0;
    for (int word = 0; word < WORDS; word++) begin
      if ((word >> size_class) == (int'(addr) >> size_class)) begin
        mask[word] = 1'b1;
      end
    end
    return mask;
  endfunction

  assign free_addr = env_free_addr;

  // Settled free words, and whether the request can be served from them:
  // own blocks in the VRF's pages but the lent one, a whole page that is not
  // the reserve under a hold, or the reserve when it is home
  logic [WORDS-1:0] settled;
  logic             own_covered;
  logic [      2:0] whole_pages;
  logic             covered;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      settled[word] = !held[word] && (!freed[word] || age[word] >= AGE_W'(SETTLED));
    end
    own_covered = 1'b0;
    whole_pages = '0;
    for (int page = 0; page < WORDS / 4; page++) begin
      logic [3:0] words;
      logic       mine;
      logic       foreign;
      words   = settled[page*4+:4];
      mine    = 1'b0;
      foreign = 1'b0;
      for (int word = 0; word < 4; word++) begin
        if (held[page*4+word]) begin
          mine    = mine || (held_vrf[page*4+word] == env_req_vrf);
          foreign = foreign || (held_vrf[page*4+word] != env_req_vrf);
        end
      end
      if (words == 4'hf) begin
        whole_pages = whole_pages + 1'b1;
      end else if (mine && !foreign && !(lend_open && lend_page == 2'(page))) begin
        if (env_req_class == 2'd0 && words != 4'h0) begin
          own_covered = 1'b1;
        end
        if (env_req_class == 2'd1 && (words[1:0] == 2'b11 || words[3:2] == 2'b11)) begin
          own_covered = 1'b1;
        end
      end
    end
    case (req.mode)
      ALLOC_HOLD: covered = own_covered || whole_pages >= 3'd2;
      ALLOC_RESERVE: covered = own_covered || (!lend_open && !lent_c2);
      default: covered = own_covered;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      held_vrf     <= '0;
      block_start  <= '0;
      block_class  <= '0;
      freed        <= '0;
      age          <= '0;
      open_valid   <= 1'b0;
      open_vrf     <= 1'b0;
      open_class   <= '0;
      open_covered <= 1'b0;
      open_mode    <= ALLOC_OWN;
      open_wait    <= '0;
      lend_open    <= 1'b0;
      lend_page    <= '0;
      lend_freed   <= 1'b0;
      lent_c2_q    <= 1'b0;
    end else begin
      lent_c2_q <= lent_c2;
      if (rsp_valid && rsp_lent) begin
        lend_freed <= 1'b0;
      end else if (free_fire && lend_open && free_addr[3:2] == lend_page) begin
        lend_freed <= 1'b1;
      end
      if (rsp_valid && rsp_lent) begin
        lend_open <= 1'b1;
        lend_page <= rsp_addr[3:2];
      end else if (lent_c2_q && !lent_c2) begin
        lend_open <= 1'b0;
      end
      for (int word = 0; word < WORDS; word++) begin
        if (age[word] != AGE_W'(AGE_CAP)) begin
          age[word] <= age[word] + 1'b1;
        end
      end
      if (open_valid && open_wait != AGE_W'(AGE_CAP)) begin
        open_wait <= open_wait + 1'b1;
      end
      held <= (held | (rsp_valid ? rsp_mask : '0)) & ~(free_fire ? block_mask(free_addr, env_free_class) : '0);
      if (rsp_valid) begin
        open_valid <= 1'b0;
        for (int word = 0; word < WORDS; word++) begin
          if (block_mask(ADDR_BITS'(rsp_addr), open_class) [word]) begin
            held_vrf[word] <= open_vrf;
          end
        end
        block_start[ADDR_BITS'(rsp_addr)] <= 1'b1;
        block_class[ADDR_BITS'(rsp_addr)] <= open_class;
      end
      if (req_fire) begin
        open_valid   <= 1'b1;
        open_vrf     <= env_req_vrf;
        open_class   <= env_req_class;
        open_covered <= covered;
        open_mode    <= req.mode;
        open_wait    <= '0;
      end
      if (free_fire) begin
        block_start[free_addr] <= 1'b0;
        for (int word = 0; word < WORDS; word++) begin
          if (block_mask(free_addr, env_free_class) [word]) begin
            freed[word] <= 1'b1;
            age[word]   <= AGE_W'(1);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic       past_valid = 1'b0;
  logic       past_req_valid;
  logic       past_req_ready;
  alloc_req_t past_req;
  logic       past_free_valid;
  logic       past_free_ready;
  free_req_t  past_free;

  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    past_req_valid  <= env_req_valid;
    past_req_ready  <= req_ready;
    past_req        <= req;
    past_free_valid <= env_free_valid;
    past_free_ready <= free_ready;
    past_free       <= free_req;
  end

  always_comb begin
    assume (env_req_class <= 2'(TOP_CLASS));
    assume (env_req_mode <= 2'd2);

    // One lent block at a time, as the merge engine borrows
    if (env_req_valid && req.mode == ALLOC_RESERVE) begin
      assume (!lend_open && !lent_c2 && !(open_valid && open_mode == ALLOC_RESERVE));
    end
    if (env_free_valid) begin
      assume (block_start[free_addr] && held[free_addr]);
      assume (block_class[free_addr] == env_free_class && held_vrf[free_addr] == env_free_vrf);
    end
    if (past_valid && past_req_valid && !past_req_ready) begin
      assume (env_req_valid && req == past_req);
    end
    if (past_valid && past_free_valid && !past_free_ready) begin
      assume (env_free_valid && free_req == past_free);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic rsp_owned;
  logic rsp_early;
  logic rsp_foreign;
  logic rsp_page_used;

  always_comb begin
    rsp_mask      = block_mask(ADDR_BITS'(rsp_addr), open_class);
    rsp_owned     = |(rsp_mask & held);
    rsp_early     = 1'b0;
    rsp_foreign   = 1'b0;
    rsp_page_used = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      if ((word >> TOP_CLASS) == (int'(ADDR_BITS'(rsp_addr)) >> TOP_CLASS) && held[word]) begin
        rsp_page_used = 1'b1;
        if (held_vrf[word] != open_vrf) begin
          rsp_foreign = 1'b1;
        end
      end
    end
    for (int word = 0; word < WORDS; word++) begin
      if (rsp_mask[word] && freed[word] && age[word] < AGE_W'(RECLAIM_DELAY)) begin
        rsp_early = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Answers only to a request, inside the pool and aligned
      if (rsp_valid) begin
        assert (open_valid);
        assert (rsp_addr < POOL_ADDR_W'(WORDS));
        assert ((rsp_addr & ((POOL_ADDR_W'(1) << open_class) - 1'b1)) == '0);
      end

      // No block owned twice
      if (rsp_valid) begin
        assert (!rsp_owned);
      end

      // Nothing reused before the reclaim delay
      if (rsp_valid) begin
        assert (!rsp_early);
      end

      // No block in a page that holds another VRF's blocks, and none in the
      // lent reserve page while it is lent
      if (rsp_valid) begin
        assert (!rsp_foreign);
        assert (!(lend_open && rsp_addr[3:2] == lend_page));
      end

      // A fresh page only under a hold, the reserve only in reserve mode and
      // at its base, both from a page that holds nothing
      if (rsp_valid && rsp_page) begin
        assert (open_mode == ALLOC_HOLD && !rsp_lent && !rsp_page_used);
      end
      if (rsp_valid && rsp_lent) begin
        assert (open_mode == ALLOC_RESERVE && rsp_addr[1:0] == 2'b00 && !rsp_page_used);
      end

      // No allocation failure while the guarantees hold
      if (open_valid && open_covered) begin
        assert (open_wait < AGE_W'(FAST_BOUND));
      end

      // Lend and return of the reserve
      cover (rsp_valid && rsp_lent);
      cover (lent_c2_q && !lent_c2 && lend_freed);
    end
  end

endmodule
