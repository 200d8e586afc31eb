// =============================================================================
// tb_alloc.sv : allocator unit testbench
// =============================================================================

module tb;
  import chn_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam int unsigned NUM_VRF = 4;
  localparam int unsigned LF1_WORDS = 1024;
  localparam int unsigned C2_WORDS = 1024;
  localparam int unsigned LF2_WORDS = 2048;
  localparam int unsigned C3_WORDS = 1024;
  localparam int unsigned LF3_WORDS = 1024;
  localparam int unsigned MAX_WORDS = 2048;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned ALLOC_TIMEOUT = 2_000;
  localparam int unsigned RANDOM_OPS = 4_000;

  localparam int unsigned POOL_WORDS[NUM_POOLS] = '{LF1_WORDS, C2_WORDS, LF2_WORDS, C3_WORDS, LF3_WORDS};
  localparam int unsigned PAGE_CLASS[NUM_POOLS] = '{4, 2, 6, 2, 6};
  localparam int unsigned RESERVED_PAGES[NUM_POOLS] = '{1, 0, 0, 0, 0};

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  longint      cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    failed++;
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    finish();
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] cfg_pool_min;
  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] cfg_pool_max;
  logic                                                      init_done;
  logic                                                      charge_valid;
  logic        [      VRF_W-1:0]                             charge_vrf;
  logic        [      LEN_W-1:0]                             charge_len;
  logic                                                      charge_done;
  status_e                                                   charge_code;
  logic                                                      release_valid;
  logic        [      VRF_W-1:0]                             release_vrf;
  pool_pages_t                                               release_pages;
  logic                                                      req_valid;
  logic                                                      req_ready;
  alloc_req_t                                                req;
  logic                                                      rsp_valid;
  logic        [POOL_ADDR_W-1:0]                             rsp_addr;
  logic                                                      rsp_page;
  logic                                                      rsp_lent;
  logic        [  NUM_POOLS-1:0]                             lent;
  logic                                                      quiet;
  logic                                                      free_valid;
  logic                                                      free_ready;
  free_req_t                                                 free_req;
  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] vrf_owned;
  logic        [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] vrf_charged;
  pool_words_t                                               pool_free;
  pool_words_t                                               pool_live;
  pool_words_t                                               pool_charged;

  chn_alloc #(
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .cfg_pool_min             (cfg_pool_min),
      .cfg_pool_max             (cfg_pool_max),
      .upd_alloc_charge_valid   (charge_valid),
      .upd_alloc_charge_vrf     (charge_vrf),
      .upd_alloc_charge_len     (charge_len),
      .alloc_upd_charge_done    (charge_done),
      .alloc_upd_charge_code    (charge_code),
      .merge_alloc_release_valid(release_valid),
      .merge_alloc_release_vrf  (release_vrf),
      .merge_alloc_release_pages(release_pages),
      .merge_alloc_req_valid    (req_valid),
      .alloc_merge_req_ready    (req_ready),
      .merge_alloc_req          (req),
      .alloc_merge_rsp_valid    (rsp_valid),
      .alloc_merge_rsp_addr     (rsp_addr),
      .alloc_merge_rsp_page     (rsp_page),
      .alloc_merge_rsp_lent     (rsp_lent),
      .alloc_merge_lent         (lent),
      .alloc_merge_quiet        (quiet),
      .merge_alloc_free_valid   (free_valid),
      .alloc_merge_free_ready   (free_ready),
      .merge_alloc_free         (free_req),
      .alloc_regs_vrf_live      (vrf_owned),
      .alloc_regs_vrf_charged   (vrf_charged),
      .alloc_regs_pool_free     (pool_free),
      .alloc_regs_pool_live     (pool_live),
      .alloc_regs_pool_charged  (pool_charged)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int pool;
    int size_class;
    int vrf;
    int addr;
  } block_t;

  int     holder  [NUM_POOLS] [MAX_WORDS];
  longint freed_at[NUM_POOLS] [MAX_WORDS];
  block_t blocks  [        $];
  longint pending [  NUM_VRF] [NUM_POOLS];

  function automatic int page_words(input int pool);
    return 1 << PAGE_CLASS[pool];
  endfunction

  function automatic int pages_of(input int pool);
    return POOL_WORDS[pool] / page_words(pool);
  endfunction

  function automatic int usable_pages(input int pool);
    return pages_of(pool) - RESERVED_PAGES[pool];
  endfunction

  // A page belongs to the VRF holding words in it
  function automatic int page_holder(input int pool, input int page);
    int owner;
    owner = -1;
    for (int word = page * page_words(pool); word < (page + 1) * page_words(pool); word++) begin
      if (holder[pool][word] >= 0) begin
        owner = holder[pool][word];
      end
    end
    return owner;
  endfunction

  function automatic int model_owned_pages(input int vrf, input int pool);
    int count;
    count = 0;
    for (int page = RESERVED_PAGES[pool]; page < pages_of(pool); page++) begin
      if (page_holder(pool, page) == vrf) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int model_free_pages(input int pool);
    int count;
    count = 0;
    for (int page = RESERVED_PAGES[pool]; page < pages_of(pool); page++) begin
      if (page_holder(pool, page) < 0) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint model_live(input int pool);
    longint count;
    count = 0;
    for (int word = 0; word < POOL_WORDS[pool]; word++) begin
      if (holder[pool][word] >= 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // Frees still in reclaim count as free, since the allocator waits for them
  function automatic bit model_can_alloc(input int vrf, input int pool, input int size_class,
                                         input bit own_pages = 1'b0);
    int words;
    words = 1 << size_class;
    for (int page = RESERVED_PAGES[pool]; page < pages_of(pool); page++) begin
      int owner;
      owner = page_holder(pool, page);
      if ((owner < 0 && !own_pages) || owner == vrf) begin
        for (int base = page * page_words(pool); base < (page + 1) * page_words(pool); base += words) begin
          bit clear;
          clear = 1'b1;
          for (int word = base; word < base + words; word++) begin
            if (holder[pool][word] >= 0) begin
              clear = 1'b0;
            end
          end
          if (clear) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic longint ceil_pages(input longint words, input int pool);
    return (words + page_words(pool) - 1) / page_words(pool);
  endfunction

  // A charge is refused for quota when it takes the VRF above its maximum in
  // any pool. It is refused as full when, in a pool it grows, the free pages
  // cannot cover the merge reserve and, for every VRF, the larger of its
  // unmet minimum and its pending charges.
  function automatic status_e expected_code(input int vrf, input logic [LEN_W-1:0] len);
    pool_words_t words;
    bit          quota;
    bit          full;
    words = add_charge(len);
    quota = 1'b0;
    full  = 1'b0;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      longint need;
      longint owned;
      owned = longint'(model_owned_pages(vrf, pool)) * page_words(pool);
      if (owned + pending[vrf][pool] + longint'(words[pool]) > longint'(cfg_pool_max[vrf][pool])) begin
        quota = 1'b1;
      end
      need = 1;
      for (int other = 0; other < NUM_VRF; other++) begin
        longint unmet;
        longint claim;
        longint pend;
        unmet = ceil_pages(longint'(cfg_pool_min[other][pool]), pool) - model_owned_pages(other, pool);
        pend  = pending[other][pool] + ((other == vrf) ? longint'(words[pool]) : 0);
        claim = ceil_pages(pend, pool);
        if (unmet > claim) begin
          claim = unmet;
        end
        need += claim;
      end
      if (words[pool] != 0 && need > model_free_pages(pool)) begin
        full = 1'b1;
      end
    end
    return quota ? STS_QUOTA : (full ? STS_FULL : STS_OK);
  endfunction

  // ===========================================================================
  // Bus tasks
  // ===========================================================================

  task automatic alloc_block(input int vrf, input int pool, input int size_class, output int addr);
    int     words;
    int     page;
    longint start;
    @(negedge clk);
    req_valid      = 1'b1;
    req.vrf        = VRF_W'(vrf);
    req.pool       = pool_e'(pool);
    req.size_class = CLASS_W'(size_class);
    req.mode       = ALLOC_HOLD;
    while (!req_ready) @(negedge clk);
    start = cycle;
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) begin
      if (cycle - start > ALLOC_TIMEOUT) begin
        check(1'b0, $sformatf("allocation of class %0d in pool %0d for VRF %0d not answered", size_class, pool, vrf));
        finish();
      end
      @(negedge clk);
    end
    addr  = int'(rsp_addr);
    words = 1 << size_class;
    page  = addr / page_words(pool);

    // Placement against the model
    check(addr % words == 0 && addr + words <= POOL_WORDS[pool] && page >= RESERVED_PAGES[pool], $sformatf(
          "block %0d of class %0d placed inside pool %0d", addr, size_class, pool));
    check(page_holder(pool, page) < 0 || page_holder(pool, page) == vrf, $sformatf(
          "block %0d of VRF %0d in a page of another VRF", addr, vrf));
    for (int word = addr; word < addr + words; word++) begin
      if (holder[pool][word] >= 0) begin
        check(1'b0, $sformatf("word %0d of pool %0d handed out twice", word, pool));
      end else if (freed_at[pool][word] >= 0 && cycle - freed_at[pool][word] < RECLAIM_DELAY) begin
        check(1'b0, $sformatf(
              "word %0d of pool %0d reused %0d cycles after its free", word, pool, cycle - freed_at[pool][word]));
      end
      holder[pool][word] = vrf;
    end
    blocks.push_back('{pool, size_class, vrf, addr});
  endtask

  task automatic free_block(input int index);
    block_t block;
    block = blocks[index];
    blocks.delete(index);
    @(negedge clk);
    free_valid          = 1'b1;
    free_req.vrf        = VRF_W'(block.vrf);
    free_req.pool       = pool_e'(block.pool);
    free_req.size_class = CLASS_W'(block.size_class);
    free_req.addr       = POOL_ADDR_W'(block.addr);
    while (!free_ready) @(negedge clk);
    for (int word = block.addr; word < block.addr + (1 << block.size_class); word++) begin
      holder[block.pool][word]   = -1;
      freed_at[block.pool][word] = cycle;
    end
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  task automatic charge(input int vrf, input int len, output status_e code);
    @(negedge clk);
    charge_valid = 1'b1;
    charge_vrf   = VRF_W'(vrf);
    charge_len   = LEN_W'(len);
    @(negedge clk);
    while (!charge_done) @(negedge clk);
    code = charge_code;
    @(negedge clk);
    charge_valid = 1'b0;
    if (code == STS_OK) begin
      pool_words_t words;
      words = add_charge(LEN_W'(len));
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        pending[vrf][pool] += longint'(words[pool]);
      end
    end
  endtask

  task automatic charge_expect(input int vrf, input int len, input string what);
    status_e expected;
    status_e code;
    expected = expected_code(vrf, LEN_W'(len));
    charge(vrf, len, code);
    check(code == expected, $sformatf(
          "%s: charge of /%0d for VRF %0d gave %s, model %s", what, len, vrf, code.name(), expected.name()));
  endtask

  task automatic release_charge(input int vrf, input int len);
    pool_words_t words;
    @(negedge clk);
    release_valid = 1'b1;
    release_vrf   = VRF_W'(vrf);
    release_pages = hold_pages(LEN_W'(len));
    @(negedge clk);
    release_valid = 1'b0;
    words = add_charge(LEN_W'(len));
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      pending[vrf][pool] -= longint'(words[pool]);
    end
  endtask

  // Waits until every free has passed its delay and reached the free lists
  task automatic drain();
    int quiet;
    quiet = 0;
    repeat (RECLAIM_DELAY + 2) @(negedge clk);
    while (quiet < 4) begin
      @(negedge clk);
      if (dut.u_reclaim.count_q == '0 && &dut.pool_idle) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic compare_accounting(input string what);
    // Grants and releases reach the counts two cycles late
    repeat (3) @(negedge clk);
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      longint charged;
      charged = 0;
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        check(longint'(vrf_owned[vrf][pool]) == longint'(model_owned_pages(vrf, pool)) * page_words(pool), $sformatf(
              "%s: VRF %0d pool %0d owns %0d words, model %0d pages",
              what,
              vrf,
              pool,
              vrf_owned[vrf][pool],
              model_owned_pages(
                  vrf, pool
              )
              ));
        check(longint'(vrf_charged[vrf][pool]) == pending[vrf][pool], $sformatf(
              "%s: VRF %0d pool %0d charged %0d, model %0d", what, vrf, pool, vrf_charged[vrf][pool], pending[vrf][pool]
              ));
        charged += pending[vrf][pool];
      end
      check(longint'(pool_free[pool]) == longint'(model_free_pages(pool)) * page_words(pool), $sformatf(
            "%s: pool %0d free %0d words, model %0d pages", what, pool, pool_free[pool], model_free_pages(pool)));
      check(longint'(pool_live[pool]) == model_live(pool), $sformatf(
            "%s: pool %0d live %0d words, model %0d", what, pool, pool_live[pool], model_live(pool)));
      check(longint'(pool_charged[pool]) == charged, $sformatf(
            "%s: pool %0d charged %0d, model %0d", what, pool, pool_charged[pool], charged));
    end
  endtask

  task automatic free_all_of(input int vrf, input int pool);
    for (int index = blocks.size() - 1; index >= 0; index--) begin
      if (blocks[index].vrf == vrf && blocks[index].pool == pool) begin
        free_block(index);
      end
    end
  endtask

  task automatic free_everything();
    while (blocks.size() != 0) begin
      free_block(int'($urandom_range(blocks.size() - 1)));
    end
    drain();
  endtask

  task automatic release_everything();
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        check(pending[vrf][pool] >= 0, "pending charge never negative");
      end
    end
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        pending[vrf][pool] = 0;
      end
    end
  endtask

  task automatic reset_config();
    for (int vrf = 0; vrf < MAX_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        cfg_pool_min[vrf][pool] = '0;
        cfg_pool_max[vrf][pool] = WORDS_W'(POOL_WORDS[pool]);
      end
    end
  endtask

  function automatic int count_blocks(input int vrf, input int pool);
    int count;
    count = 0;
    foreach (blocks[index]) begin
      if (blocks[index].vrf == vrf && blocks[index].pool == pool) begin
        count++;
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic test_init();
    longint start;
    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      if (cycle - start > MAX_WORDS + 16) begin
        check(1'b0, "initialization finished within the pool depth");
        finish();
      end
    end
    check(1'b1, "initialization finished within the pool depth");
    compare_accounting("after init");
  endtask

  task automatic test_buddy_joins();
    int addr;
    int first_page;

    // One page filled word by word, then freed in random order
    for (int word = 0; word < 64; word++) begin
      alloc_block(0, POOL_LF2, 0, addr);
      if (word == 0) begin
        first_page = addr / 64;
      end
      check(addr / 64 == first_page, "one-word blocks stay in the first page until it is full");
    end
    compare_accounting("LF2 page full of words");
    free_everything();
    compare_accounting("LF2 page joined");

    // Mixed classes, freed in reverse
    for (int size = 0; size <= 6; size++) begin
      alloc_block(1, POOL_LF2, size, addr);
      alloc_block(1, POOL_LF1, (size > 4) ? 4 : size, addr);
      alloc_block(1, POOL_C2, (size > 2) ? 2 : size, addr);
    end
    compare_accounting("mixed classes");
    while (blocks.size() != 0) begin
      free_block(blocks.size() - 1);
    end
    drain();
    compare_accounting("mixed classes joined");

    // A whole page is handed out again after the joins
    alloc_block(2, POOL_LF2, 6, addr);
    alloc_block(3, POOL_LF2, 6, addr);
    free_everything();
    compare_accounting("buddy joins done");
  endtask

  task automatic test_reclaim_delay();
    int     addr;
    int     index;
    int     reused;
    longint freed;
    longint answered;
    bit     saw_full;

    // Every C2 page to VRF 0
    for (int page = 0; page < pages_of(POOL_C2); page++) begin
      alloc_block(0, POOL_C2, 2, addr);
    end
    check(pool_free[POOL_C2] == '0, "C2 has no free page");

    // The freed page comes back only after the delay
    index  = int'($urandom_range(blocks.size() - 1));
    reused = blocks[index].addr;
    free_block(index);
    freed = freed_at[POOL_C2][reused];
    alloc_block(1, POOL_C2, 2, addr);
    answered = cycle;
    check(addr == reused, "the only free page is handed out");
    check(answered - freed >= RECLAIM_DELAY, $sformatf("reuse after %0d cycles", answered - freed));
    check(answered - freed <= RECLAIM_DELAY + 16, $sformatf(
          "reuse within the delay and a few cycles, took %0d", answered - freed));

    // Ready falls while the queue is full
    saw_full = 1'b0;
    fork
      begin
        for (int count = 0; count < 12; count++) begin
          free_block(int'($urandom_range(blocks.size() - 1)));
        end
      end
      begin
        repeat (RECLAIM_DELAY) begin
          @(negedge clk);
          if (free_valid && !free_ready) begin
            saw_full = 1'b1;
          end
        end
      end
    join
    check(saw_full, "free ready falls while the reclaim queue is full");
    free_everything();
    compare_accounting("reclaim delay done");
  endtask

  task automatic test_quota();
    reset_config();
    cfg_pool_max[0][POOL_LF2] = WORDS_W'(64);
    charge_expect(0, 24, "quota first");
    charge_expect(0, 24, "quota second");
    repeat (3) @(negedge clk);
    check(vrf_charged[0][POOL_LF2] == WORDS_W'(64), "LF2 charge of VRF 0 is 64 words");
    check(pool_charged[POOL_LF1] == WORDS_W'(16), "LF1 pool charge is 16 words");
    begin
      status_e code;
      charge(0, 24, code);
      check(code == STS_QUOTA, "third /24 above the LF2 maximum is refused for quota");
    end
    charge_expect(1, 24, "other VRF unaffected");
    release_charge(0, 24);
    charge_expect(0, 24, "quota after release");
    charge_expect(0, 8, "short prefix still fits");

    // Lowering the maximum below usage refuses every add of the VRF
    cfg_pool_max[0][POOL_LF3] = WORDS_W'(0);
    begin
      status_e code;
      charge(0, 25, code);
      check(code == STS_QUOTA, "add refused when LF3 maximum is zero");
    end
    compare_accounting("quota");
    release_charge(0, 24);
    release_charge(0, 24);
    release_charge(0, 8);
    release_charge(1, 24);
    compare_accounting("quota released");
    reset_config();
  endtask

  // A grant and a release of one VRF land in the same cycle
  task automatic test_grant_with_release();
    status_e     expected;
    pool_words_t words;
    reset_config();
    charge_expect(0, 24, "before the overlap");
    expected = expected_code(0, 24);
    @(negedge clk);
    charge_valid = 1'b1;
    charge_vrf   = VRF_W'(0);
    charge_len   = LEN_W'(24);
    repeat (7) @(negedge clk);
    release_valid = 1'b1;
    release_vrf   = VRF_W'(0);
    release_pages = hold_pages(LEN_W'(24));
    @(negedge clk);
    release_valid = 1'b0;
    check(charge_done && charge_code == expected, "charge answered in the release cycle");
    @(negedge clk);
    charge_valid = 1'b0;
    words = add_charge(LEN_W'(24));
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (expected == STS_OK) begin
        pending[0][pool] += longint'(words[pool]);
      end
      pending[0][pool] -= longint'(words[pool]);
    end
    compare_accounting("grant with release");
    release_charge(0, 24);
    compare_accounting("grant with release done");
  endtask

  // A grant of one VRF and a release of another land in the same cycle
  task automatic test_grant_with_other_release();
    status_e     expected;
    pool_words_t grant_words;
    pool_words_t release_words;
    reset_config();
    charge_expect(1, 32, "before the other VRF's release");
    expected = expected_code(0, 24);
    @(negedge clk);
    charge_valid = 1'b1;
    charge_vrf   = VRF_W'(0);
    charge_len   = LEN_W'(24);
    repeat (7) @(negedge clk);
    release_valid = 1'b1;
    release_vrf   = VRF_W'(1);
    release_pages = hold_pages(LEN_W'(32));
    @(negedge clk);
    release_valid = 1'b0;
    check(charge_done && charge_code == expected, "charge answered in the other VRF's release cycle");
    @(negedge clk);
    charge_valid  = 1'b0;
    grant_words   = add_charge(LEN_W'(24));
    release_words = add_charge(LEN_W'(32));
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (expected == STS_OK) begin
        pending[0][pool] += longint'(grant_words[pool]);
      end
      pending[1][pool] -= longint'(release_words[pool]);
    end
    compare_accounting("grant with another VRF's release");
    if (expected == STS_OK) begin
      release_charge(0, 24);
    end
    compare_accounting("grant with another VRF's release done");
  endtask

  task automatic test_full();
    status_e code;
    reset_config();

    // VRF 1 holds a minimum of every LF3 page but the reserve
    cfg_pool_min[1][POOL_LF3] = WORDS_W'((usable_pages(POOL_LF3) - 1) * 64);
    charge(0, 25, code);
    check(code == STS_FULL, "charge into LF3 refused full behind another minimum");
    check(expected_code(0, 25) == STS_FULL, "model agrees on full");
    charge_expect(0, 24, "no LF3 charge, no refusal");
    charge(1, 25, code);
    check(code == STS_OK, "VRF with the minimum charges against it");
    charge_expect(1, 25, "second charge still inside the minimum");
    release_charge(1, 25);
    release_charge(1, 25);
    release_charge(0, 24);
    compare_accounting("full");
    reset_config();
  endtask

  // Another VRF leaves only one-word holes
  task automatic test_dr9();
    int      addr;
    int      min_pages;
    status_e code;
    reset_config();
    min_pages = 4;
    cfg_pool_min[0][POOL_LF1] = WORDS_W'(min_pages * 16);
    while (model_free_pages(
        POOL_LF1
    ) > min_pages + 1) begin
      alloc_block(1, POOL_LF1, 0, addr);
    end
    for (int index = blocks.size() - 1; index >= 0; index--) begin
      if (blocks[index].addr % 2 == 0) begin
        free_block(index);
      end
    end
    drain();
    compare_accounting("DR-9 holes");
    check(model_can_alloc(1, POOL_LF1, 0, 1'b1) && !model_can_alloc(1, POOL_LF1, 1, 1'b1),
          "holes of VRF 1 are one word");
    charge_expect(0, 10, "DR-9 charge of the VRF with a minimum");
    check(pending[0][POOL_LF1] == 8, "DR-9 charge granted");
    alloc_block(0, POOL_LF1, 4, addr);
    alloc_block(0, POOL_LF1, 3, addr);
    alloc_block(0, POOL_LF1, 1, addr);
    compare_accounting("DR-9 top class");
    check(vrf_owned[0][POOL_LF1] == WORDS_W'(32), "DR-9 VRF 0 owns two pages");
    release_charge(0, 10);
    free_everything();
    compare_accounting("DR-9 done");
    reset_config();
  endtask

  // Fragmentation by one VRF takes away another VRF's minimum
  task automatic test_fragmentation();
    int      addr;
    int      held_words;
    status_e code;
    reset_config();
    held_words = 512;
    cfg_pool_min[0][POOL_LF2] = WORDS_W'(held_words);

    // A and B alternate one-word segments
    for (int word = 0; word < held_words; word++) begin
      alloc_block(0, POOL_LF2, 0, addr);
      alloc_block(1, POOL_LF2, 0, addr);
    end
    compare_accounting("interleaved words");
    check(vrf_owned[0][POOL_LF2] == WORDS_W'(held_words), "A owns exactly its words in pages");

    // C fills the pool down to the merge reserve
    while (model_free_pages(
        POOL_LF2
    ) > 1) begin
      alloc_block(2, POOL_LF2, 6, addr);
    end
    charge(2, 24, code);
    check(code == STS_FULL, "C is refused once only the reserve is free");

    // A deletes every route
    free_all_of(0, POOL_LF2);
    drain();
    compare_accounting("A emptied");
    check(pool_free[POOL_LF2] == WORDS_W'(held_words + 64), "A's pages and the reserve are free");
    charge_expect(0, 24, "A adds after deleting everything");
    check(pending[0][POOL_LF2] == 32, "A's add is granted");
    alloc_block(0, POOL_LF2, 6, addr);
    compare_accounting("A top class");
    release_charge(0, 24);
    free_everything();
    compare_accounting("fragmentation done");
    reset_config();
  endtask

  // Pool filled through one VRF, then frees return memory
  task automatic test_dr5(input bit other_minimum);
    int      addr;
    int      granted;
    int      old_index;
    status_e code;
    string   what;
    reset_config();
    what = other_minimum ? "DR-5 with a minimum" : "DR-5";
    if (other_minimum) begin
      cfg_pool_min[1][POOL_LF3] = WORDS_W'(3 * 64);
    end

    // Charges until the pool refuses
    granted = 0;
    do begin
      status_e expected;
      expected = expected_code(0, 25);
      charge(0, 25, code);
      check(code == expected, $sformatf("%s: charge %0d gave %s, model %s", what, granted, code.name(), expected.name()
            ));
      if (code == STS_OK) begin
        granted++;
      end
    end while (code == STS_OK && granted < 64);
    check(code == STS_FULL, $sformatf("%s: refusal is full", what));
    check(granted == 2 * (usable_pages(POOL_LF3) - 1 - (other_minimum ? 3 : 0)), $sformatf(
          "%s: %0d charges granted", what, granted));

    // The merges take what was charged
    for (int count = 0; count < granted; count++) begin
      alloc_block(0, POOL_LF3, 5, addr);
    end
    compare_accounting($sformatf("%s filled", what));

    // Delete steps copy into the reserve, then free the old block
    for (int step = 0; step < 4; step++) begin
      old_index = -1;
      foreach (blocks[index]) begin
        if (old_index < 0 && blocks[index].pool == POOL_LF3) begin
          old_index = index;
        end
      end
      alloc_block(0, POOL_LF3, 4, addr);
      free_block(old_index);
    end
    drain();
    compare_accounting($sformatf("%s delete steps", what));

    // Everything retires and memory returns
    for (int count = 0; count < granted; count++) begin
      release_charge(0, 25);
    end
    free_everything();
    compare_accounting($sformatf("%s emptied", what));
    check(pool_free[POOL_LF3] == WORDS_W'(LF3_WORDS), $sformatf("%s: all of LF3 is free", what));
    charge_expect(1, 25, $sformatf("%s: other VRF charges again", what));
    release_charge(1, 25);
    reset_config();
  endtask

  // ===========================================================================
  // Random sequences
  // ===========================================================================

  task automatic test_random(input int ops);
    int addr;
    for (int op = 0; op < ops; op++) begin
      int choice;
      choice = int'($urandom_range(99));
      if (blocks.size() != 0 && (choice < 40 || blocks.size() > 400)) begin
        free_block(int'($urandom_range(blocks.size() - 1)));
      end else begin
        int vrf;
        int pool;
        int size;
        vrf  = int'($urandom_range(NUM_VRF - 1));
        pool = int'($urandom_range(NUM_POOLS - 1));
        size = int'($urandom_range(PAGE_CLASS[pool]));
        if ($urandom_range(3) != 0 && size > 1) begin
          size = int'($urandom_range(1));
        end
        if (model_can_alloc(vrf, pool, size)) begin
          alloc_block(vrf, pool, size, addr);
        end
      end

      // Accounting and charges at quiet points
      if (op % 250 == 249) begin
        drain();
        compare_accounting($sformatf("random op %0d", op));
        for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
          for (int pool = 0; pool < NUM_POOLS; pool++) begin
            cfg_pool_min[vrf][pool] = WORDS_W'($urandom_range(POOL_WORDS[pool] / 4));
            cfg_pool_max[vrf][pool] = WORDS_W'($urandom_range(POOL_WORDS[pool]));
          end
        end
        for (int count = 0; count < 8; count++) begin
          int len;
          int vrf;
          len = int'($urandom_range(32));
          vrf = int'($urandom_range(NUM_VRF - 1));
          if ($urandom_range(2) == 0 && pending[vrf][POOL_LF1] >= 8) begin
            release_charge(vrf, 10);
          end else begin
            charge_expect(vrf, len, $sformatf("random op %0d", op));
          end
        end
      end
    end
    free_everything();
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        cfg_pool_min[vrf][pool] = '0;
      end
    end
    compare_accounting("random done");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      for (int word = 0; word < MAX_WORDS; word++) begin
        holder[pool][word]   = -1;
        freed_at[pool][word] = -1;
      end
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        pending[vrf][pool] = 0;
      end
    end
    reset_config();
    charge_valid  = 1'b0;
    charge_vrf    = '0;
    charge_len    = '0;
    release_valid = 1'b0;
    release_vrf   = '0;
    release_pages = '0;
    req_valid     = 1'b0;
    req           = '0;
    free_valid    = 1'b0;
    free_req      = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_init();
    test_buddy_joins();
    test_reclaim_delay();
    test_quota();
    test_grant_with_release();
    test_grant_with_other_release();
    test_full();
    test_dr9();
    test_fragmentation();
    test_dr5(1'b0);
    test_dr5(1'b1);
    test_random(RANDOM_OPS);
    finish();
  end

endmodule
