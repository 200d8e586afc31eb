// =============================================================================
// tb_lpm6_alloc.sv : IPv6 allocator testbench with quota reference
// =============================================================================

module tb
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 2,
    parameter int unsigned POOL_SHIFT = 4
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned POOLS = L6_NUM_POOLS;
  localparam int unsigned SEED = 32'h6c36_a110;
  localparam int unsigned OPERATIONS = 1500;
  localparam int unsigned INIT_BOUND = 20_000;
  localparam int unsigned WAIT_BOUND = 2_000;
  localparam longint CYCLE_LIMIT = 2_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  logic                             init_done;
  l6_config_t                       cfg;
  logic                             upd_alloc_charge_valid;
  logic           [      VRF_W-1:0] upd_alloc_charge_vrf;
  logic           [   L6_LEN_W-1:0] upd_alloc_charge_len;
  logic                             alloc_upd_charge_done;
  status_e                          alloc_upd_charge_code;
  logic                             merge_alloc_release_valid;
  logic           [      VRF_W-1:0] merge_alloc_release_vrf;
  l6_pool_pages_t                   merge_alloc_release_pages;
  logic                             merge_alloc_req_valid;
  logic                             alloc_merge_req_ready;
  l6_alloc_req_t                    merge_alloc_req;
  logic                             alloc_merge_rsp_valid;
  logic           [POOL_ADDR_W-1:0] alloc_merge_rsp_addr;
  logic                             alloc_merge_rsp_page;
  logic                             alloc_merge_rsp_lent;
  logic           [      POOLS-1:0] alloc_merge_lent;
  logic                             alloc_merge_quiet;
  logic           [      POOLS-1:0] merge_alloc_credit_valid;
  logic           [      VRF_W-1:0] merge_alloc_credit_vrf;
  logic           [      POOLS-1:0] alloc_merge_credit;
  logic                             merge_alloc_free_valid;
  logic                             alloc_merge_free_ready;
  l6_free_req_t                     merge_alloc_free;
  l6_pool_t                         regs_alloc_query_pool;
  logic           [      VRF_W-1:0] regs_alloc_query_vrf;
  logic           [ L6_PAGES_W-1:0] alloc_regs_pool_free_pages;
  logic           [ L6_PAGES_W-1:0] alloc_regs_pool_owned_pages;
  logic           [ L6_PAGES_W-1:0] alloc_regs_pool_held_pages;

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic logic [POOLS-1:0][31:0] pool_words_of();
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      pool_words_of[pool] = 32'(l6_pool_words(pool, POOL_SHIFT));
    end
  endfunction

  function automatic logic [POOLS-1:0][CLASS_W-1:0] pool_class_of();
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      pool_class_of[pool] = l6_pool_top(pool);
    end
  endfunction

  logic [MAX_VRF-1:0][     POOLS-1:0][L6_PAGES_W-1:0] vrf_owned_pages;
  logic [MAX_VRF-1:0][     POOLS-1:0][L6_PAGES_W-1:0] vrf_held_pages;
  logic [  POOLS-1:0][L6_PAGES_W-1:0]                 pool_free_pages;

  chn_alloc #(
      .NUM_VRF       (NUM_VRF),
      .POOLS         (POOLS),
      .POOL_WORDS    (pool_words_of()),
      .POOL_CLASS    (pool_class_of()),
      .POOL_SEL_W    (L6_POOL_ID_W),
      .RECLAIM_CYCLES(L6_RECLAIM_DELAY),
      .PAGE_QUOTA    (1'b1),
      .CHARGE_LEN_W  (L6_LEN_W),
      .HOLD_PAGES_W  (L6_HOLD_W),
      .PAGES_W       (L6_PAGES_W),
      .limit_t       (logic [L6_FRAC_W-1:0]),
      .request_t     (l6_alloc_req_t),
      .free_t        (l6_free_req_t)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .cfg_pool_min             (cfg.vrf_min),
      .cfg_pool_max             (cfg.vrf_max),
      .upd_alloc_charge_valid   (upd_alloc_charge_valid),
      .upd_alloc_charge_vrf     (upd_alloc_charge_vrf),
      .upd_alloc_charge_len     (upd_alloc_charge_len),
      .alloc_upd_charge_done    (alloc_upd_charge_done),
      .alloc_upd_charge_code    (alloc_upd_charge_code),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_req_valid    (merge_alloc_req_valid),
      .alloc_merge_req_ready    (alloc_merge_req_ready),
      .merge_alloc_req          (merge_alloc_req),
      .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .alloc_merge_rsp_page     (alloc_merge_rsp_page),
      .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
      .alloc_merge_lent         (alloc_merge_lent),
      .alloc_merge_quiet        (alloc_merge_quiet),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .alloc_merge_credit       (alloc_merge_credit),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (alloc_merge_free_ready),
      .merge_alloc_free         (merge_alloc_free),
      .alloc_regs_vrf_live      (vrf_owned_pages),
      .alloc_regs_vrf_charged   (vrf_held_pages),
      .alloc_regs_pool_free     (pool_free_pages),
      .alloc_regs_pool_live     (),
      .alloc_regs_pool_charged  ()
  );

  chn_alloc_query #(
      .NUM_VRF   (NUM_VRF),
      .POOLS     (POOLS),
      .POOL_SEL_W(L6_POOL_ID_W),
      .COUNT_W   (L6_PAGES_W)
  ) u_query (
      .clk        (clk),
      .rst_n      (rst_n),
      .vrf_owned  (vrf_owned_pages),
      .vrf_held   (vrf_held_pages),
      .pool_free  (pool_free_pages),
      .query_pool (regs_alloc_query_pool),
      .query_vrf  (regs_alloc_query_vrf),
      .query_free (alloc_regs_pool_free_pages),
      .query_owned(alloc_regs_pool_owned_pages),
      .query_held (alloc_regs_pool_held_pages)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ===========================================================================
  // Reference of the page counts and the quota rules
  // ===========================================================================

  typedef struct {
    int pool;
    int vrf;
    int addr;
  } block_t;

  int          owned            [MAX_VRF] [POOLS];
  int          held             [MAX_VRF] [POOLS];
  int          free_pages       [  POOLS];
  bit          lent             [  POOLS];
  block_t      blocks           [      $];
  bit          taken            [  POOLS] [int];

  int unsigned codes            [      3];
  int unsigned quota_pools_hit;
  int unsigned minimum_refusals;

  function automatic int pool_pages(input int pool);
    return int'(l6_pool_words(pool, POOL_SHIFT) >> l6_pool_top(pool));
  endfunction

  function automatic int capped(input int fraction);
    return (fraction > 256) ? 256 : fraction;
  endfunction

  function automatic int max_pages(input int vrf, input int pool);
    return (capped(int'(cfg.vrf_max[vrf])) * pool_pages(pool)) / 256;
  endfunction

  // Over the pages a VRF can own: the reserve page and LF1's shared empty page stay out
  function automatic int min_pages(input int vrf, input int pool);
    return (capped(int'(cfg.vrf_min[vrf])) * (pool_pages(pool) - ((pool == L6_POOL_LF1) ? 2 : 1))) / 256;
  endfunction

  // The specification's check, in order: quota on owned pages, full on
  // pending holds, full on the claims with a lent reserve counted free, then ok
  function automatic status_e expected_code(input int vrf, input int len);
    l6_pool_pages_t hold;
    bit             full;
    hold = l6_hold_pages(L6_LEN_W'(len));
    full = 1'b0;
    for (int pool = 0; pool < POOLS; pool++) begin
      if (hold[pool] != 0 && owned[vrf][pool] + int'(hold[pool]) > max_pages(vrf, pool)) begin
        return STS_QUOTA;
      end
    end
    for (int pool = 0; pool < POOLS; pool++) begin
      int claims;
      if (hold[pool] == 0) continue;
      if (owned[vrf][pool] + held[vrf][pool] + int'(hold[pool]) > max_pages(vrf, pool)) full = 1'b1;
      claims = 0;
      for (int other = 0; other < NUM_VRF; other++) begin
        int after;
        int unmet;
        after = held[other][pool] + ((other == vrf) ? int'(hold[pool]) : 0);
        unmet = min_pages(other, pool) - owned[other][pool];
        if (unmet < 0) unmet = 0;
        claims += (after > unmet) ? after : unmet;
      end
      if (free_pages[pool] + int'(lent[pool]) < 1 + claims) full = 1'b1;
    end
    return full ? STS_FULL : STS_OK;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic settle();
    int waited;
    waited = 0;
    repeat (4) @(posedge clk);
    while (!alloc_merge_quiet && waited < WAIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    check(alloc_merge_quiet, "allocator never quiet");
    repeat (2) @(posedge clk);
  endtask

  task automatic charge(input int vrf, input int len, output status_e want);
    int             waited;
    l6_pool_pages_t hold;
    want = expected_code(vrf, len);
    hold = l6_hold_pages(L6_LEN_W'(len));
    upd_alloc_charge_valid <= 1'b1;
    upd_alloc_charge_vrf   <= VRF_W'(vrf);
    upd_alloc_charge_len   <= L6_LEN_W'(len);
    @(posedge clk);
    upd_alloc_charge_valid <= 1'b0;
    waited = 0;
    while (!alloc_upd_charge_done && waited < WAIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    check(alloc_upd_charge_done, "charge never answered");
    check(alloc_upd_charge_code == want, $sformatf(
          "charge of VRF %0d /%0d answered %0d, expected %0d", vrf, len, alloc_upd_charge_code, want));
    if (want == STS_OK) begin
      for (int pool = 0; pool < POOLS; pool++) held[vrf][pool] += int'(hold[pool]);
    end
    codes[int'(want)]++;
    repeat (3) @(posedge clk);
  endtask

  // A directed charge, whose code must also be the one the case was built for
  task automatic charge_expect(input int vrf, input int len, input status_e intended, input string finding);
    status_e want;
    charge(vrf, len, want);
    check(want == intended, $sformatf(
          "%s: the reference gives %0d for VRF %0d /%0d, the case expects %0d", finding, want, vrf, len, intended));
  endtask

  task automatic release_all(input int vrf);
    while (held[vrf].sum() > 0) release_hold(vrf);
  endtask

  task automatic release_hold(input int vrf);
    l6_pool_pages_t pages;
    pages = '0;
    for (int pool = 0; pool < POOLS; pool++) begin
      if (held[vrf][pool] > 0) begin
        int count;
        count = $urandom_range(0, (held[vrf][pool] > 40) ? 40 : held[vrf][pool]);
        pages[pool] = L6_HOLD_W'(count);
        held[vrf][pool] -= count;
      end
    end
    merge_alloc_release_valid <= 1'b1;
    merge_alloc_release_vrf   <= VRF_W'(vrf);
    merge_alloc_release_pages <= pages;
    @(posedge clk);
    merge_alloc_release_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // A whole page taken under a hold, as the merge engine takes a fresh page
  block_t loan;

  task automatic take_page(input int vrf, input int pool, input alloc_mode_e mode, input bit keep_loan = 1'b0);
    int     waited;
    block_t block;
    merge_alloc_req_valid      <= 1'b1;
    merge_alloc_req.vrf        <= VRF_W'(vrf);
    merge_alloc_req.pool       <= l6_pool_t'(pool);
    merge_alloc_req.size_class <= l6_pool_top(pool);
    merge_alloc_req.mode       <= mode;
    @(posedge clk);
    while (!alloc_merge_req_ready) @(posedge clk);
    merge_alloc_req_valid <= 1'b0;
    waited = 0;
    while (!alloc_merge_rsp_valid && waited < WAIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    check(alloc_merge_rsp_valid, "allocation never answered");
    block.pool = pool;
    block.vrf  = vrf;
    block.addr = int'(alloc_merge_rsp_addr);
    check(block.addr % (1 << l6_pool_top(pool)) == 0 && block.addr < int'(l6_pool_words(pool, POOL_SHIFT
          )) && !(pool == L6_POOL_LF1 && block.addr < 16), $sformatf(
          "page %0d of pool %0d out of place", block.addr, pool));
    check(!taken[pool].exists(block.addr), $sformatf("page %0d of pool %0d handed out twice", block.addr, pool));
    check(alloc_merge_rsp_lent == (mode == ALLOC_RESERVE), "lent flag differs from the mode");
    taken[pool][block.addr] = 1'b1;
    if (mode == ALLOC_RESERVE) begin
      free_pages[pool]--;
      lent[pool] = 1'b1;
      settle();
      check(alloc_merge_lent[pool], "reserve not shown as lent");
      loan = block;
      if (!keep_loan) give_back(block, 1'b1);
    end else begin
      owned[vrf][pool]++;
      held[vrf][pool]--;
      free_pages[pool]--;
      blocks.push_back(block);
      settle();
    end
  endtask

  task automatic give_back(input block_t block, input bit from_loan);
    merge_alloc_free_valid      <= 1'b1;
    merge_alloc_free.vrf        <= VRF_W'(block.vrf);
    merge_alloc_free.pool       <= l6_pool_t'(block.pool);
    merge_alloc_free.size_class <= l6_pool_top(block.pool);
    merge_alloc_free.addr       <= POOL_ADDR_W'(block.addr);
    @(posedge clk);
    while (!alloc_merge_free_ready) @(posedge clk);
    merge_alloc_free_valid <= 1'b0;
    taken[block.pool].delete(block.addr);
    if (!from_loan) owned[block.vrf][block.pool]--;
    free_pages[block.pool]++;
    if (from_loan) lent[block.pool] = 1'b0;
    settle();
    if (from_loan) check(!alloc_merge_lent[block.pool], "reserve not home after its return");
  endtask

  task automatic query(input int vrf, input int pool);
    regs_alloc_query_pool <= l6_pool_t'(pool);
    regs_alloc_query_vrf  <= VRF_W'(vrf);
    repeat (3) @(posedge clk);
    check(
        int'(alloc_regs_pool_free_pages) == free_pages[pool] &&
          int'(alloc_regs_pool_owned_pages) == owned[vrf][pool] &&
          int'(alloc_regs_pool_held_pages) == held[vrf][pool],
        $sformatf(
        "pool %0d VRF %0d reads free %0d owned %0d held %0d, expected %0d %0d %0d",
        pool,
        vrf,
        alloc_regs_pool_free_pages,
        alloc_regs_pool_owned_pages,
        alloc_regs_pool_held_pages,
        free_pages[pool],
        owned[vrf][pool],
        held[vrf][pool]
        ));
  endtask

  function automatic int random_fraction();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 8;
      2: return 32;
      3: return 64;
      4: return 128;
      5: return 200;
      6: return 256;
      default: return $urandom_range(257, 511);
    endcase
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        0, 5
    ))
      0: return $urandom_range(0, 16);
      1: return $urandom_range(17, 64);
      default: return $urandom_range(65, 128);
    endcase
  endfunction

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic set_limits(input int vrf, input int minimum, input int maximum);
    cfg.vrf_min[vrf] = L6_FRAC_W'(minimum);
    cfg.vrf_max[vrf] = L6_FRAC_W'(maximum);
    repeat (2) @(posedge clk);
  endtask

  // Minimums that sum to the whole pool leave room for an add within one
  task automatic directed_minimums();
    for (int vrf = 0; vrf < NUM_VRF; vrf++) set_limits(vrf, 256 / NUM_VRF, 256);
    for (int vrf = 0; vrf < NUM_VRF; vrf++) charge_expect(vrf, 128, STS_OK, "LS-1");
    for (int vrf = 0; vrf < NUM_VRF; vrf++) release_all(vrf);
    for (int vrf = 0; vrf < NUM_VRF; vrf++) set_limits(vrf, 0, 256);
  endtask

  // Pending holds over the maximum answer full, owned pages over it quota
  task automatic directed_pending_holds();
    localparam int unsigned LF2 = 2;
    localparam int unsigned LF3 = 4;
    int     smallest;
    block_t block;
    smallest = 256 / pool_pages(LF2);
    set_limits(0, 0, smallest - 1);
    charge_expect(0, 17, STS_QUOTA, "LS-4 below the smallest maximum");
    charge_expect(0, 16, STS_OK, "LS-4 below the smallest maximum");
    release_all(0);
    set_limits(0, 0, smallest);
    charge_expect(0, 64, STS_OK, "LS-4");
    charge_expect(0, 64, STS_FULL, "LS-4 second add while the first is pending");
    take_page(0, LF3, ALLOC_HOLD);
    block = blocks.pop_back();
    release_all(0);
    charge_expect(0, 64, STS_QUOTA, "LS-4 with an owned page");
    give_back(block, 1'b0);
    set_limits(0, 0, 256);
  endtask

  // Another VRF's lent reserve page does not refuse an add within a minimum
  task automatic directed_lent_reserve();
    localparam int unsigned C2 = 1;
    int     minimum;
    block_t owned_blocks[$];
    set_limits(1, 128, 256);
    minimum = min_pages(1, C2);
    for (int page = 0; page < pool_pages(C2) - 1 - minimum; page++) begin
      charge_expect(0, 20, STS_OK, "LS-7 fill");
      take_page(0, C2, ALLOC_HOLD);
      owned_blocks.push_back(blocks.pop_back());
    end
    release_all(0);
    charge_expect(1, 20, STS_OK, "LS-7 with the reserve home");
    release_all(1);
    take_page(0, C2, ALLOC_RESERVE, 1'b1);
    charge_expect(1, 20, STS_OK, "LS-7 with the reserve lent");
    release_all(1);
    give_back(loan, 1'b1);
    while (owned_blocks.size() > 0) give_back(owned_blocks.pop_front(), 1'b0);
    set_limits(1, 0, 256);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int waited;
    void'($urandom(SEED));
    cycle = 0;
    rst_n = 1'b0;
    cfg   = '0;
    for (int vrf = 0; vrf < MAX_VRF; vrf++) cfg.vrf_max[vrf] = L6_FRAC_W'(256);
    upd_alloc_charge_valid    = 1'b0;
    upd_alloc_charge_vrf      = '0;
    upd_alloc_charge_len      = '0;
    merge_alloc_release_valid = 1'b0;
    merge_alloc_release_vrf   = '0;
    merge_alloc_release_pages = '0;
    merge_alloc_req_valid     = 1'b0;
    merge_alloc_req           = '0;
    merge_alloc_credit_valid  = '0;
    merge_alloc_credit_vrf    = '0;
    merge_alloc_free_valid    = 1'b0;
    merge_alloc_free          = '0;
    regs_alloc_query_pool     = '0;
    regs_alloc_query_vrf      = '0;
    for (int pool = 0; pool < POOLS; pool++) begin
      free_pages[pool] = pool_pages(pool) - ((pool == L6_POOL_LF1) ? 1 : 0);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Initialization
    waited = 0;
    while (!init_done && waited < INIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    check(init_done, "initialization never finished");
    $display("tb: initialization took %0d cycles", waited);
    for (int pool = 0; pool < POOLS; pool++) query($urandom_range(0, NUM_VRF - 1), pool);

    directed_minimums();
    directed_pending_holds();
    directed_lent_reserve();

    // Random charges, pages, releases and reserve loans
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int vrf;
      int pool;
      vrf = $urandom_range(0, NUM_VRF - 1);
      if (operation % 60 == 0) begin
        for (int other = 0; other < NUM_VRF; other++) begin
          cfg.vrf_max[other] = L6_FRAC_W'(random_fraction());
          cfg.vrf_min[other] = ($urandom_range(0, 2) == 0) ? L6_FRAC_W'(random_fraction() / 2) : '0;
        end
        repeat (2) @(posedge clk);
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          status_e code;
          charge(vrf, random_len(), code);
        end
        4, 5: begin
          // A page under a hold, in a pool where the VRF holds one
          pool = $urandom_range(0, POOLS - 1);
          if (held[vrf][pool] > 0 && free_pages[pool] > 1) take_page(vrf, pool, ALLOC_HOLD);
        end
        6: begin
          if (blocks.size() > 0) begin
            int     pick;
            block_t block;
            pick  = $urandom_range(0, blocks.size() - 1);
            block = blocks[pick];
            blocks.delete(pick);
            give_back(block, 1'b0);
          end
        end
        7:       release_hold(vrf);
        8: begin
          pool = $urandom_range(0, POOLS - 1);
          if (free_pages[pool] > 0 && !alloc_merge_lent[pool]) take_page(vrf, pool, ALLOC_RESERVE);
        end
        default: query(vrf, $urandom_range(0, POOLS - 1));
      endcase
    end

    // Everything back: the pools balance and nothing is held
    while (blocks.size() > 0) begin
      block_t block;
      block = blocks.pop_front();
      give_back(block, 1'b0);
    end
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      while (held[vrf].sum() > 0) release_hold(vrf);
    end
    for (int pool = 0; pool < POOLS; pool++) begin
      for (int vrf = 0; vrf < NUM_VRF; vrf++) query(vrf, pool);
    end

    $display("tb: charges ok %0d quota %0d full %0d, %0d cycles", codes[0], codes[1], codes[2], cycle);
    check(codes[0] > 50 && codes[1] > 20 && codes[2] > 20, "a charge code was seldom seen");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
