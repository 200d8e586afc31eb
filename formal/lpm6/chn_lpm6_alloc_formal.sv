// =============================================================================
// chn_lpm6_alloc_formal.sv : IPv6 allocator proof harness on small pools
// =============================================================================

module chn_lpm6_alloc_formal
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_lpm6_formal_pkg::*;
(
    input logic       clk,
    input logic [4:0] env_min_0,
    input logic [4:0] env_min_1,
    input logic [4:0] env_max_0,
    input logic [4:0] env_max_1,
    input logic       env_charge_valid,
    input logic       env_charge_vrf,
    input logic [7:0] env_charge_len,
    input logic       env_release_valid,
    input logic       env_release_vrf,
    input logic [5:0] env_release_pages,
    input logic [2:0] env_credit_valid,
    input logic       env_credit_vrf,
    input logic       env_req_valid,
    input logic       env_req_vrf,
    input logic [1:0] env_req_class,
    input logic [1:0] env_req_mode,
    input logic       env_free_valid,
    input logic [3:0] env_free_addr
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // LF1, C2 and LF2 at their IPv6 page sizes, with 4, 4 and 2 pages. Blocks
  // are taken and freed in C2, and holds are charged in all three.
  localparam int unsigned NUM_VRF = 2;
  localparam int unsigned POOLS = 3;
  localparam int unsigned WATCH = 1;
  localparam int unsigned WORDS = 16;
  localparam int unsigned ADDR_BITS = 4;
  localparam int unsigned PAGE_BITS = 2;
  localparam logic [POOLS-1:0][31:0] POOL_WORDS = {32'd128, 32'(WORDS), 32'd64};
  localparam logic [POOLS-1:0][CLASS_W-1:0] POOL_CLASS = {l6_pool_top(2), l6_pool_top(1), l6_pool_top(0)};
  localparam int unsigned POOL_PAGES[POOLS] = '{4, 4, 2};


  // The reclaim delay is cut so that a reuse falls within the depth. The
  // reclaim queue is proved apart at the IPv6 delay.
  localparam int unsigned RECLAIM_CYCLES = 4;
  localparam int unsigned AGE_W = 3;

  localparam int unsigned GAP_W = 5;

  localparam int unsigned COUNT_W = L6_PAGES_W;
  localparam int unsigned SUM_W = COUNT_W + 2;

  typedef logic [L6_FRAC_W-1:0] limit_t;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Allocator at the IPv6 page quota
  // ===========================================================================

  limit_t        [    MAX_VRF-1:0]                             cfg_min;
  limit_t        [    MAX_VRF-1:0]                             cfg_max;
  logic                                                        init_done;
  logic                                                        charge_done;
  status_e                                                     charge_code;
  logic          [      POOLS-1:0][L6_HOLD_W-1:0]              release_pages;
  logic                                                        req_ready;
  l6_alloc_req_t                                               req;
  logic                                                        rsp_valid;
  logic          [POOL_ADDR_W-1:0]                             rsp_addr;
  logic                                                        rsp_page;
  logic                                                        rsp_lent;
  logic          [      POOLS-1:0]                             lent;
  logic                                                        quiet;
  logic          [      POOLS-1:0]                             credit;
  logic                                                        free_ready;
  l6_free_req_t                                                free_req;
  logic          [    MAX_VRF-1:0][    POOLS-1:0][COUNT_W-1:0] vrf_owned;
  logic          [    MAX_VRF-1:0][    POOLS-1:0][COUNT_W-1:0] vrf_held;
  logic          [      POOLS-1:0][  COUNT_W-1:0]              pool_free;
  logic          [      POOLS-1:0][  WORDS_W-1:0]              pool_live;
  logic          [      POOLS-1:0][  COUNT_W-1:0]              pool_held;

  // Limits are multiples of 1/16. In these pools they give every set of page
  // limits that finer fractions give.
  always_comb begin
    cfg_min    = '0;
    cfg_max    = '0;
    cfg_min[0] = {env_min_0, 4'd0};
    cfg_min[1] = {env_min_1, 4'd0};
    cfg_max[0] = {env_max_0, 4'd0};
    cfg_max[1] = {env_max_1, 4'd0};
    for (int pool = 0; pool < POOLS; pool++) begin
      release_pages[pool] = L6_HOLD_W'(env_release_pages[2*pool+:2]);
    end
  end

  assign req.vrf        = VRF_W'(env_req_vrf);
  assign req.pool       = L6_POOL_ID_W'(WATCH);
  assign req.size_class = CLASS_W'(env_req_class);
  assign req.mode       = alloc_mode_e'(env_req_mode);

  chn_alloc #(
      .NUM_VRF       (NUM_VRF),
      .POOLS         (POOLS),
      .POOL_WORDS    (POOL_WORDS),
      .POOL_CLASS    (POOL_CLASS),
      .POOL_SEL_W    (L6_POOL_ID_W),
      .RECLAIM_CYCLES(RECLAIM_CYCLES),
      .PAGE_QUOTA    (1'b1),
      .CHARGE_LEN_W  (L6_LEN_W),
      .HOLD_PAGES_W  (L6_HOLD_W),
      .PAGES_W       (L6_PAGES_W),
      .limit_t       (limit_t),
      .request_t     (l6_alloc_req_t),
      .free_t        (l6_free_req_t)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .cfg_pool_min             (cfg_min),
      .cfg_pool_max             (cfg_max),
      .upd_alloc_charge_valid   (env_charge_valid),
      .upd_alloc_charge_vrf     (VRF_W'(env_charge_vrf)),
      .upd_alloc_charge_len     (env_charge_len),
      .alloc_upd_charge_done    (charge_done),
      .alloc_upd_charge_code    (charge_code),
      .merge_alloc_release_valid(env_release_valid),
      .merge_alloc_release_vrf  (VRF_W'(env_release_vrf)),
      .merge_alloc_release_pages(release_pages),
      .merge_alloc_req_valid    (env_req_valid),
      .alloc_merge_req_ready    (req_ready),
      .merge_alloc_req          (req),
      .alloc_merge_rsp_valid    (rsp_valid),
      .alloc_merge_rsp_addr     (rsp_addr),
      .alloc_merge_rsp_page     (rsp_page),
      .alloc_merge_rsp_lent     (rsp_lent),
      .alloc_merge_lent         (lent),
      .alloc_merge_quiet        (quiet),
      .merge_alloc_credit_valid (env_credit_valid),
      .merge_alloc_credit_vrf   (VRF_W'(env_credit_vrf)),
      .alloc_merge_credit       (credit),
      .merge_alloc_free_valid   (env_free_valid),
      .alloc_merge_free_ready   (free_ready),
      .merge_alloc_free         (free_req),
      .alloc_regs_vrf_live      (vrf_owned),
      .alloc_regs_vrf_charged   (vrf_held),
      .alloc_regs_pool_free     (pool_free),
      .alloc_regs_pool_live     (pool_live),
      .alloc_regs_pool_charged  (pool_held)
  );

  // ===========================================================================
  // Merge engine model: blocks it holds in C2 and when it freed them
  // ===========================================================================

  function automatic logic [WORDS-1:0] block_mask(input logic [ADDR_BITS-1:0] addr, input logic [1:0] size_class);
    logic [WORDS-1:0] mask;
    for (int word = 0; word < WORDS; word++) begin
      mask[word] = (word >> size_class) == (int'(addr) >> size_class);
    end
    return mask;
  endfunction

  logic        [    WORDS-1:0]            held;
  logic        [    WORDS-1:0]            word_vrf;
  logic        [    WORDS-1:0]            block_start;
  logic        [    WORDS-1:0]            block_vrf;
  logic        [    WORDS-1:0][      1:0] block_class;
  logic        [    WORDS-1:0][AGE_W-1:0] free_age;
  logic        [    WORDS-1:0]            freed;
  logic                                   open_valid;
  logic                                   open_vrf;
  logic        [          1:0]            open_class;
  alloc_mode_e                            open_mode;
  logic                                   lend_open;
  logic        [PAGE_BITS-1:0]            lend_page;
  logic                                   lent_watch_q;
  logic        [    WORDS-1:0]            rsp_mask;
  logic        [    WORDS-1:0]            free_mask;
  logic                                   req_fire;
  logic                                   free_fire;

  assign free_req.vrf        = VRF_W'(block_vrf[env_free_addr]);
  assign free_req.pool       = L6_POOL_ID_W'(WATCH);
  assign free_req.size_class = CLASS_W'(block_class[env_free_addr]);
  assign free_req.addr       = POOL_ADDR_W'(env_free_addr);

  assign req_fire            = env_req_valid && req_ready;
  assign free_fire           = env_free_valid && free_ready;
  assign rsp_mask            = block_mask(ADDR_BITS'(rsp_addr), open_class);
  assign free_mask           = block_mask(env_free_addr, block_class[env_free_addr]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      word_vrf     <= '0;
      block_start  <= '0;
      block_vrf    <= '0;
      block_class  <= '0;
      free_age     <= '0;
      freed        <= '0;
      open_valid   <= 1'b0;
      open_vrf     <= 1'b0;
      open_class   <= '0;
      open_mode    <= ALLOC_OWN;
      lend_open    <= 1'b0;
      lend_page    <= '0;
      lent_watch_q <= 1'b0;
    end else begin
      lent_watch_q <= lent[WATCH];
      held         <= (held | (rsp_valid ? rsp_mask : '0)) & ~(free_fire ? free_mask : '0);

      for (int word = 0; word < WORDS; word++) begin
        if (free_age[word] != AGE_W'(RECLAIM_CYCLES)) begin
          free_age[word] <= free_age[word] + 1'b1;
        end
        if (rsp_valid && rsp_mask[word]) begin
          word_vrf[word] <= open_vrf;
        end
        if (free_fire && free_mask[word]) begin
          freed[word]    <= 1'b1;
          free_age[word] <= AGE_W'(1);
        end
      end

      if (rsp_valid) begin
        open_valid                        <= 1'b0;
        block_start[ADDR_BITS'(rsp_addr)] <= 1'b1;
        block_vrf[ADDR_BITS'(rsp_addr)]   <= open_vrf;
        block_class[ADDR_BITS'(rsp_addr)] <= open_class;
      end
      if (free_fire) begin
        block_start[env_free_addr] <= 1'b0;
      end
      if (req_fire) begin
        open_valid <= 1'b1;
        open_vrf   <= env_req_vrf;
        open_class <= env_req_class;
        open_mode  <= req.mode;
      end

      // The lend lasts from its answer until the pool has the reserve home
      if (rsp_valid && rsp_lent) begin
        lend_open <= 1'b1;
        lend_page <= rsp_addr[ADDR_BITS-1-:PAGE_BITS];
      end else if (lent_watch_q && !lent[WATCH]) begin
        lend_open <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Limits in pages, from the fractions
  // ===========================================================================

  logic [NUM_VRF-1:0][POOLS-1:0][SUM_W-1:0] min_pages;
  logic [NUM_VRF-1:0][POOLS-1:0][SUM_W-1:0] max_pages;
  logic [  POOLS-1:0][SUM_W-1:0]            claimed;
  logic [  POOLS-1:0][SUM_W-1:0]            free_now;

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      claimed[pool]  = '0;
      free_now[pool] = SUM_W'(pool_free[pool]) + SUM_W'(lent[pool]);
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        logic [SUM_W-1:0] owned;
        logic [SUM_W-1:0] unmet;
        min_pages[vrf][pool] = SUM_W'(fraction_pages(cfg_min[vrf], POOL_PAGES[pool] - kept_pages(pool)));
        max_pages[vrf][pool] = SUM_W'(fraction_pages(cfg_max[vrf], POOL_PAGES[pool]));
        owned = SUM_W'(vrf_owned[vrf][pool]);
        unmet = (min_pages[vrf][pool] > owned) ? min_pages[vrf][pool] - owned : '0;
        claimed[pool] = claimed[pool] + ((unmet > SUM_W'(vrf_held[vrf][pool])) ? unmet : SUM_W'(vrf_held[vrf][pool]));
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                          past_valid = 1'b0;
  logic                          past_req_valid;
  logic                          past_req_ready;
  l6_alloc_req_t                 past_req;
  logic                          past_free_valid;
  logic                          past_free_ready;
  logic          [ADDR_BITS-1:0] past_free_addr;
  logic          [          9:0] past_min;
  logic          [          9:0] past_max;
  logic          [    GAP_W-1:0] charge_gap;
  logic          [          1:0] release_recent;

  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    past_req_valid  <= env_req_valid;
    past_req_ready  <= req_ready;
    past_req        <= req;
    past_free_valid <= env_free_valid;
    past_free_ready <= free_ready;
    past_free_addr  <= env_free_addr;
    past_min        <= {env_min_1, env_min_0};
    past_max        <= {env_max_1, env_max_0};
    release_recent  <= {release_recent[0], env_release_valid};
    if (!rst_n) begin
      charge_gap <= GAP_W'(CHARGE_GAP);
    end else if (env_charge_valid) begin
      charge_gap <= '0;
    end else if (charge_gap != GAP_W'(CHARGE_GAP)) begin
      charge_gap <= charge_gap + 1'b1;
    end
  end

  always_comb begin
    // Limits stay as written, the minimums within the whole pool
    if (past_valid) begin
      assume ({env_min_1, env_min_0} == past_min && {env_max_1, env_max_0} == past_max);
    end
    assume (env_min_0 <= 5'd16 && env_min_1 <= 5'd16 && env_max_0 <= 5'd16 && env_max_1 <= 5'd16);
    assume (6'(env_min_0) + 6'(env_min_1) <= 6'd16);

    // One charge a decision
    if (env_charge_valid) begin
      assume (rst_n && charge_gap == GAP_W'(CHARGE_GAP));
    end

    // A release gives back no more than the VRF holds, once the entry has
    // taken its blocks, and a page is taken under a hold only while one is
    // left. Released pages leave the counts two cycles later.
    if (env_release_valid) begin
      assume (rst_n && !open_valid && !env_req_valid && release_recent == '0);
      for (int pool = 0; pool < POOLS; pool++) begin
        assume (SUM_W'(release_pages[pool]) <= SUM_W'(vrf_held[env_release_vrf][pool]));
      end
    end
    if (env_req_valid && req.mode == ALLOC_HOLD) begin
      assume (vrf_held[env_req_vrf][WATCH] != '0 && release_recent == '0);
    end
    if (env_credit_valid != '0) begin
      assume (rst_n);
    end

    // Blocks are asked for in classes up to a page, and the reserve is lent
    // once at a time
    assume (env_req_class <= 2'd2);
    assume (env_req_mode <= 2'd2);
    if (env_req_valid && req.mode == ALLOC_RESERVE) begin
      assume (!lend_open && !lent[WATCH] && !(open_valid && open_mode == ALLOC_RESERVE));
    end

    // Only blocks that the engine holds are freed
    if (env_free_valid) begin
      assume (block_start[env_free_addr] && held[env_free_addr]);
    end

    if (past_valid && past_req_valid && !past_req_ready) begin
      assume (env_req_valid && req == past_req);
    end
    if (past_valid && past_free_valid && !past_free_ready) begin
      assume (env_free_valid && env_free_addr == past_free_addr);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic rsp_early;
  logic rsp_foreign;

  always_comb begin
    rsp_early   = 1'b0;
    rsp_foreign = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      if (rsp_mask[word] && freed[word] && free_age[word] < AGE_W'(RECLAIM_CYCLES)) begin
        rsp_early = 1'b1;
      end
      if ((word >> (ADDR_BITS - PAGE_BITS)) == (int'(ADDR_BITS'(rsp_addr)) >> (ADDR_BITS - PAGE_BITS))
          && held[word] && word_vrf[word] != open_vrf) begin
        rsp_foreign = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid) begin
        // An answer to a request, inside the pool and aligned
        assert (open_valid);
        assert (rsp_addr < POOL_ADDR_W'(WORDS));
        assert ((rsp_addr & ((POOL_ADDR_W'(1) << open_class) - 1'b1)) == '0);

        // No block owned twice, or handed out again before the reclaim delay
        assert ((rsp_mask & held) == '0);
        assert (!rsp_early);

        // A page holds the blocks of one VRF, and the lent reserve page only
        // the lent block
        assert (!rsp_foreign);
        assert (!(lend_open && rsp_addr[ADDR_BITS-1-:PAGE_BITS] == lend_page));

        // The reserve is lent only in reserve mode
        assert (!rsp_lent || open_mode == ALLOC_RESERVE);
      end

      // Pool guarantee: the free pages cover the merge reserve and every
      // VRF's holds or unmet minimum, and no VRF owns and holds past its
      // maximum
      if (init_done) begin
        for (int pool = 0; pool < POOLS; pool++) begin
          assert (free_now[pool] >= claimed[pool] + 1'b1);
          for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
            assert (SUM_W'(vrf_owned[vrf][pool]) + SUM_W'(vrf_held[vrf][pool]) <= max_pages[vrf][pool]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cover points of the cover run
  // ===========================================================================

  logic page_taken;
  logic lend_returned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_taken    <= 1'b0;
      lend_returned <= 1'b0;
    end else begin
      if (rsp_valid && rsp_page) begin
        page_taken <= 1'b1;
      end
      if (lent_watch_q && !lent[WATCH]) begin
        lend_returned <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (charge_done && charge_code == STS_OK && dut.u_charge.hold_s7[WATCH] != '0);
      cover (rsp_valid && rsp_page);
      cover (rsp_valid && rsp_lent);
      cover (lend_returned);
      cover (rsp_valid && (rsp_mask & freed) != '0);
      cover (page_taken && rsp_valid && rsp_lent);
    end
  end

endmodule
