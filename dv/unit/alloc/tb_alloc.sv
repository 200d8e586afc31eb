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

  // Longest allocation wait for memory in the reclaim queue: the reclaim
  // delay, then eight queued frees, the one it needs and itself at 40 cycles
  localparam int unsigned ALLOC_BOUND = RECLAIM_DELAY + 10 * 40;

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
  logic        [  NUM_POOLS-1:0]                             credit_valid;
  logic        [      VRF_W-1:0]                             credit_vrf;
  logic        [  NUM_POOLS-1:0]                             credit;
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
      .merge_alloc_credit_valid (credit_valid),
      .merge_alloc_credit_vrf   (credit_vrf),
      .alloc_merge_credit       (credit),
      .merge_alloc_free_valid   (free_valid),
      .alloc_merge_free_ready   (free_ready),
      .merge_alloc_free         (free_req),
      .alloc_regs_vrf_live      (vrf_owned),
      .alloc_regs_vrf_charged   (vrf_charged),
      .alloc_regs_pool_free     (pool_free),
      .alloc_regs_pool_live     (pool_live),
      .alloc_regs_pool_charged  (pool_charged)
  );

  // The merge engine's step, driven here, gates the checker's reserve check
  logic step_busy;

  initial begin
    step_busy = 1'b0;
    force dut.u_alloc_chk.merge_step_busy = step_busy;
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int pool;
    int size_class;
    int vrf;
    int addr;
  } block_t;

  typedef enum {
    FROM_OWN,
    FROM_SHARED,
    FROM_RESERVE,
    FROM_UNSURE,
    FROM_NOWHERE
  } source_e;

  int     holder      [NUM_POOLS] [MAX_WORDS];
  longint freed_at    [NUM_POOLS] [MAX_WORDS];
  block_t blocks      [        $];
  longint held        [  NUM_VRF] [NUM_POOLS];
  int     reserve_page[NUM_POOLS];
  bit     model_lent  [NUM_POOLS];
  int     lent_vrf    [NUM_POOLS];
  int     last_vrf    [NUM_POOLS] [MAX_WORDS];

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

  function automatic bit lent_page(input int pool, input int page);
    return model_lent[pool] && page == reserve_page[pool];
  endfunction

  // The lent reserve page belongs to no VRF
  function automatic int model_owned_pages(input int vrf, input int pool);
    int count;
    count = 0;
    for (int page = RESERVED_PAGES[pool]; page < pages_of(pool); page++) begin
      if (page_holder(pool, page) == vrf && !lent_page(pool, page)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Free pages count the reserve while it is home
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

  function automatic int model_shared_pages(input int pool);
    return model_free_pages(pool) - (model_lent[pool] ? 0 : 1);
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

  function automatic longint model_held_words(input int pool);
    longint words;
    words = 0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      words += held[vrf][pool] * page_words(pool);
    end
    return words;
  endfunction

  // A freed word is surely still in the reclaim queue for the reclaim delay,
  // and surely on a free list once the longest allocation wait has passed
  localparam longint SETTLED_AFTER = ALLOC_BOUND;

  // Every free sent before the last drain started has reached its list
  longint drained_from = 0;

  function automatic bit word_free(input int pool, input int word, input bit settled_only, input bit with_pending);
    longint age;
    if (holder[pool][word] >= 0) begin
      return 1'b0;
    end
    if (freed_at[pool][word] < 0) begin
      return 1'b1;
    end
    age = cycle - freed_at[pool][word];
    if (freed_at[pool][word] < drained_from) begin
      return 1'b1;
    end
    if (age < RECLAIM_DELAY) begin
      return with_pending;
    end
    return !settled_only || age >= SETTLED_AFTER;
  endfunction

  // Whether a block of the class fits in the VRF's own pages, counting only
  // settled frees, or frees not yet certain to be listed, or every free
  function automatic bit own_fit(input int vrf, input int pool, input int size_class, input bit settled_only,
                                 input bit with_pending);
    int words;
    words = 1 << size_class;
    for (int page = RESERVED_PAGES[pool]; page < pages_of(pool); page++) begin
      if (page_holder(pool, page) == vrf && !lent_page(pool, page)) begin
        for (int base = page * page_words(pool); base < (page + 1) * page_words(pool); base += words) begin
          bit clear;
          clear = 1'b1;
          for (int word = base; word < base + words; word++) begin
            if (!word_free(pool, word, settled_only, with_pending)) begin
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

  // An own allocation waits for frees in reclaim
  function automatic bit model_own_fit(input int vrf, input int pool, input int size_class);
    return own_fit(vrf, pool, size_class, 1'b0, 1'b1);
  endfunction

  // Frees of the pool that may be on their lists or not, or that may not be
  // on their lists yet
  function automatic bit frees_unsettled(input int pool, input longint youngest);
    for (int word = 0; word < POOL_WORDS[pool]; word++) begin
      if (holder[pool][word] < 0 && freed_at[pool][word] >= drained_from && cycle - freed_at[pool][word] >= youngest
          && cycle - freed_at[pool][word] < SETTLED_AFTER) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Own free blocks first, then a held page or the reserve by mode. A free
  // that may or may not have reached its list leaves the source open.
  function automatic source_e model_source(input int vrf, input int pool, input int size_class,
                                           input alloc_mode_e mode);
    if (mode == ALLOC_OWN) begin
      return own_fit(vrf, pool, size_class, 1'b0, 1'b1) ? FROM_OWN : FROM_NOWHERE;
    end
    if (own_fit(vrf, pool, size_class, 1'b1, 1'b0)) begin
      return FROM_OWN;
    end
    if (frees_unsettled(pool, RECLAIM_DELAY)) begin
      return FROM_UNSURE;
    end
    if (mode == ALLOC_HOLD && model_shared_pages(pool) > 0) begin
      return FROM_SHARED;
    end else if (mode == ALLOC_RESERVE && !model_lent[pool]) begin
      return FROM_RESERVE;
    end
    return FROM_NOWHERE;
  endfunction

  function automatic longint ceil_pages(input longint words, input int pool);
    return (words + page_words(pool) - 1) / page_words(pool);
  endfunction

  // In every pool its hold grows, a hold is refused for quota when owned plus
  // held pages plus the hold exceed the VRF's maximum, and as full when the
  // free pages cannot cover the merge reserve and, for every VRF, the larger
  // of its held pages and its unmet minimum.
  function automatic status_e expected_code(input int vrf, input logic [LEN_W-1:0] len);
    pool_pages_t hold;
    bit          quota;
    bit          full;
    hold  = hold_pages(len);
    quota = 1'b0;
    full  = 1'b0;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      longint need;
      longint owned;
      if (hold[pool] == 0) begin
        continue;
      end
      owned = longint'(model_owned_pages(vrf, pool));
      if ((owned + held[vrf][pool] + longint'(hold[pool])) * page_words(pool) > longint'(cfg_pool_max[vrf][pool])) begin
        quota = 1'b1;
      end
      need = 1;
      for (int other = 0; other < NUM_VRF; other++) begin
        longint unmet;
        longint claim;
        unmet = ceil_pages(longint'(cfg_pool_min[other][pool]), pool) - model_owned_pages(other, pool);
        claim = held[other][pool] + ((other == vrf) ? longint'(hold[pool]) : 0);
        if (unmet > claim) begin
          claim = unmet;
        end
        need += claim;
      end
      if (need > model_free_pages(pool)) begin
        full = 1'b1;
      end
    end
    return quota ? STS_QUOTA : (full ? STS_FULL : STS_OK);
  endfunction

  // ===========================================================================
  // Bus tasks
  // ===========================================================================

  longint last_wait;

  task automatic alloc_block(input int vrf, input int pool, input int size_class, input alloc_mode_e mode,
                             output int addr);
    int      words;
    int      page;
    longint  start;
    source_e source;
    source = model_source(vrf, pool, size_class, mode);
    if (source == FROM_NOWHERE || source == FROM_UNSURE) begin
      check(1'b0, $sformatf(
            "testbench asks class %0d in pool %0d for VRF %0d with source %s", size_class, pool, vrf, source.name()));
      finish();
    end
    @(negedge clk);
    req_valid      = 1'b1;
    req.vrf        = VRF_W'(vrf);
    req.pool       = pool_e'(pool);
    req.size_class = CLASS_W'(size_class);
    req.mode       = mode;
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
    last_wait = cycle - start;
    addr      = int'(rsp_addr);
    words     = 1 << size_class;
    page      = addr / page_words(pool);

    // Source and placement against the model
    check(rsp_page == (source == FROM_SHARED) && rsp_lent == (source == FROM_RESERVE), $sformatf(
          "class %0d in pool %0d for VRF %0d: page %0d lent %0d, model source %s",
          size_class,
          pool,
          vrf,
          rsp_page,
          rsp_lent,
          source.name()
          ));
    check(addr % words == 0 && addr + words <= POOL_WORDS[pool] && page >= RESERVED_PAGES[pool], $sformatf(
          "block %0d of class %0d placed inside pool %0d", addr, size_class, pool));
    case (source)
      FROM_OWN:
      check((page_holder(pool, page) == vrf || (page_holder(pool, page
            ) < 0 && last_vrf[pool][page] == vrf)) && !lent_page(pool, page), $sformatf(
            "block %0d of VRF %0d in one of its own pages", addr, vrf));
      FROM_SHARED:
      check(page_holder(pool, page) < 0 && page != reserve_page[pool], $sformatf(
            "block %0d of VRF %0d in a fresh page", addr, vrf));
      default:
      check(addr == reserve_page[pool] * page_words(pool), $sformatf(
            "block %0d of VRF %0d at the reserve's base %0d", addr, vrf, reserve_page[pool] * page_words(pool)));
    endcase
    for (int word = addr; word < addr + words; word++) begin
      if (holder[pool][word] >= 0) begin
        check(1'b0, $sformatf("word %0d of pool %0d handed out twice", word, pool));
      end else if (freed_at[pool][word] >= 0 && cycle - freed_at[pool][word] < RECLAIM_DELAY) begin
        check(1'b0, $sformatf(
              "word %0d of pool %0d reused %0d cycles after its free", word, pool, cycle - freed_at[pool][word]));
      end
      holder[pool][word] = vrf;
    end
    last_vrf[pool][page] = vrf;
    if (source == FROM_SHARED) begin
      held[vrf][pool]--;
    end else if (source == FROM_RESERVE) begin
      model_lent[pool] = 1'b1;
      lent_vrf[pool]   = vrf;
    end
    blocks.push_back('{pool, size_class, vrf, addr});
  endtask

  // A free inside the lent page returns the reserve. A free that leaves a
  // page of the borrowing VRF whole makes that page the reserve instead.
  task automatic free_block(input int index);
    block_t block;
    int     page;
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
    page = block.addr / page_words(block.pool);
    if (lent_page(block.pool, page)) begin
      model_lent[block.pool] = 1'b0;
    end else if (model_lent[block.pool] && lent_vrf[block.pool] == block.vrf && page_holder(block.pool, page) < 0) begin
      reserve_page[block.pool] = page;
      model_lent[block.pool]   = 1'b0;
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
      pool_pages_t hold;
      hold = hold_pages(LEN_W'(len));
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        held[vrf][pool] += longint'(hold[pool]);
      end
    end
  endtask

  task automatic charge_expect(input int vrf, input int len, input string what);
    status_e expected;
    status_e code;
    expected = expected_code(vrf, LEN_W'(len));
    charge(vrf, len, code);
    check(code == expected, $sformatf(
          "%s: hold of /%0d for VRF %0d gave %s, model %s", what, len, vrf, code.name(), expected.name()));
  endtask

  task automatic release_pages_of(input int vrf, input pool_pages_t pages);
    @(negedge clk);
    release_valid = 1'b1;
    release_vrf   = VRF_W'(vrf);
    release_pages = pages;
    @(negedge clk);
    release_valid = 1'b0;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      held[vrf][pool] -= longint'(pages[pool]);
    end
  endtask

  task automatic release_charge(input int vrf, input int len);
    release_pages_of(vrf, hold_pages(LEN_W'(len)));
  endtask

  // One held page in the given pool, through the shortest prefix that holds
  // one there, with the pages it holds elsewhere released at once
  task automatic hold_one_page(input int vrf, input int pool, output status_e code);
    int          len;
    status_e     expected;
    pool_pages_t rest;
    len      = (pool == POOL_LF1) ? 16 : ((pool == POOL_C2 || pool == POOL_LF2) ? 24 : 32);
    expected = expected_code(vrf, LEN_W'(len));
    charge(vrf, len, code);
    check(code == expected, $sformatf(
          "hold of /%0d for VRF %0d gave %s, model %s", len, vrf, code.name(), expected.name()));
    if (code == STS_OK) begin
      rest       = hold_pages(LEN_W'(len));
      rest[pool] = '0;
      release_pages_of(vrf, rest);
    end
  endtask

  // An allocation as the merge engine makes it for a charged entry: own
  // space when it fits, else a page of a hold taken for it
  task automatic take_block(input int vrf, input int pool, input int size_class, output int addr, output bit taken);
    status_e code;
    taken = 1'b0;
    if (!own_fit(vrf, pool, size_class, 1'b1, 1'b0) && frees_unsettled(pool, 0)) begin
      drain();
    end
    if (model_own_fit(vrf, pool, size_class)) begin
      alloc_block(vrf, pool, size_class, ALLOC_OWN, addr);
    end else begin
      if (held[vrf][pool] == 0) begin
        if (frees_unsettled(
                0, 0
            ) || frees_unsettled(
                1, 0
            ) || frees_unsettled(
                2, 0
            ) || frees_unsettled(
                3, 0
            ) || frees_unsettled(
                4, 0
            )) begin
          drain();
        end
        hold_one_page(vrf, pool, code);
        if (code != STS_OK) begin
          return;
        end
      end
      alloc_block(vrf, pool, size_class, ALLOC_HOLD, addr);
    end
    taken = 1'b1;
  endtask

  task automatic must_take(input int vrf, input int pool, input int size_class, output int addr);
    bit taken;
    take_block(vrf, pool, size_class, addr, taken);
    check(taken, $sformatf("VRF %0d takes class %0d in pool %0d", vrf, size_class, pool));
  endtask

  task automatic release_everything();
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      bit more;
      do begin
        pool_pages_t pages;
        more = 1'b0;
        for (int pool = 0; pool < NUM_POOLS; pool++) begin
          check(held[vrf][pool] >= 0, $sformatf("VRF %0d holds %0d pages in pool %0d", vrf, held[vrf][pool], pool));
          pages[pool] = HOLD_W'((held[vrf][pool] > 63) ? 63 : held[vrf][pool]);
          more = more || held[vrf][pool] > 63;
        end
        if (pages != '0) begin
          release_pages_of(vrf, pages);
        end
      end while (more);
    end
  endtask

  // Waits until every free has passed its delay and reached the free lists
  task automatic drain();
    int quiet_cycles;
    quiet_cycles = 0;
    drained_from = cycle;
    repeat (RECLAIM_DELAY + 2) @(negedge clk);
    while (quiet_cycles < 4) begin
      @(negedge clk);
      if (quiet) begin
        quiet_cycles++;
      end else begin
        quiet_cycles = 0;
      end
    end
  endtask

  task automatic compare_accounting(input string what);
    // Grants and releases reach the counts two cycles late
    repeat (3) @(negedge clk);
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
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
        check(longint'(vrf_charged[vrf][pool]) == held[vrf][pool] * page_words(pool), $sformatf(
              "%s: VRF %0d pool %0d holds %0d words, model %0d pages",
              what,
              vrf,
              pool,
              vrf_charged[vrf][pool],
              held[vrf][pool]
              ));
      end
      check(longint'(pool_free[pool]) == longint'(model_free_pages(pool)) * page_words(pool), $sformatf(
            "%s: pool %0d free %0d words, model %0d pages", what, pool, pool_free[pool], model_free_pages(pool)));
      check(longint'(pool_live[pool]) == model_live(pool), $sformatf(
            "%s: pool %0d live %0d words, model %0d", what, pool, pool_live[pool], model_live(pool)));
      check(longint'(pool_charged[pool]) == model_held_words(pool), $sformatf(
            "%s: pool %0d holds %0d words, model %0d", what, pool, pool_charged[pool], model_held_words(pool)));
      check(lent[pool] == model_lent[pool], $sformatf(
            "%s: pool %0d reserve lent %0d, model %0d", what, pool, lent[pool], model_lent[pool]));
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

  task automatic reset_config();
    for (int vrf = 0; vrf < MAX_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        cfg_pool_min[vrf][pool] = '0;
        cfg_pool_max[vrf][pool] = WORDS_W'(POOL_WORDS[pool]);
      end
    end
  endtask

  function automatic int find_block(input int vrf, input int pool, input int size_class);
    foreach (blocks[index]) begin
      if (blocks[index].vrf == vrf && blocks[index].pool == pool && blocks[index].size_class == size_class
          && !lent_page(
              pool, blocks[index].addr / page_words(pool)
          )) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int find_addr(input int pool, input int addr);
    foreach (blocks[index]) begin
      if (blocks[index].pool == pool && blocks[index].addr == addr) begin
        return index;
      end
    end
    return -1;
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
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      check(longint'(pool_free[pool]) == longint'(usable_pages(pool)) * page_words(pool), $sformatf(
            "pool %0d shows every usable page free, the reserve included", pool));
    end
  endtask

  task automatic test_buddy_joins();
    int addr;
    int first_page;

    // One page filled word by word, then freed in random order
    for (int word = 0; word < 64; word++) begin
      must_take(0, POOL_LF2, 0, addr);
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
      must_take(1, POOL_LF2, size, addr);
      must_take(1, POOL_LF1, (size > 4) ? 4 : size, addr);
      must_take(1, POOL_C2, (size > 2) ? 2 : size, addr);
    end
    compare_accounting("mixed classes");
    while (blocks.size() != 0) begin
      free_block(blocks.size() - 1);
    end
    drain();
    compare_accounting("mixed classes joined");

    // A whole page is handed out again after the joins
    must_take(2, POOL_LF2, 6, addr);
    must_take(3, POOL_LF2, 6, addr);
    free_everything();
    release_everything();
    compare_accounting("buddy joins done");
  endtask

  // An own allocation waits for the reclaim of the block it needs
  task automatic test_reclaim_delay();
    int     addr;
    int     index;
    int     reused;
    longint freed;
    longint answered;
    bit     saw_full;

    // Four LF1 pages of VRF 0, two 8-word segments each
    for (int count = 0; count < 8; count++) begin
      must_take(0, POOL_LF1, 3, addr);
    end
    drain();
    compare_accounting("LF1 segments");

    // The freed segment comes back only after the delay
    index  = int'($urandom_range(blocks.size() - 1));
    reused = blocks[index].addr;
    free_block(index);
    freed = freed_at[POOL_LF1][reused];
    alloc_block(0, POOL_LF1, 3, ALLOC_OWN, addr);
    answered = cycle;
    check(addr == reused, "the only free segment is handed out");
    check(answered - freed >= RECLAIM_DELAY, $sformatf("reuse after %0d cycles", answered - freed));
    check(answered - freed <= RECLAIM_DELAY + 16, $sformatf(
          "reuse within the delay and a few cycles, took %0d", answered - freed));
    $display("allocation wait: free to answer %0d cycles, request to answer %0d cycles", answered - freed, last_wait);

    // Seven frees of another VRF in the same pool queue ahead of the one needed
    for (int count = 0; count < 7; count++) begin
      must_take(1, POOL_LF1, 0, addr);
    end
    drain();
    for (int index = blocks.size() - 1; index >= 0; index--) begin
      if (blocks[index].vrf == 1) begin
        free_block(index);
      end
    end
    index  = find_block(0, POOL_LF1, 3);
    reused = blocks[index].addr;
    free_block(index);
    alloc_block(0, POOL_LF1, 3, ALLOC_OWN, addr);
    check(addr == reused, "the segment freed behind seven others is handed out");
    check(last_wait <= ALLOC_BOUND, $sformatf(
          "wait behind a full reclaim queue %0d cycles, bound %0d", last_wait, ALLOC_BOUND));
    $display("allocation wait: behind eight queued frees %0d cycles, bound %0d", last_wait, ALLOC_BOUND);
    drain();

    // Ready falls while the queue is full
    saw_full = 1'b0;
    fork
      begin
        for (int count = 0; count < 8; count++) begin
          must_take(2, POOL_C3, 0, addr);
        end
        for (int count = 0; count < 12; count++) begin
          free_block(blocks.size() - 1);
        end
      end
      begin
        while (!saw_full && blocks.size() != 0) begin
          @(negedge clk);
          if (free_valid && !free_ready) begin
            saw_full = 1'b1;
          end
        end
      end
    join
    check(saw_full, "free ready falls while the reclaim queue is full");
    free_everything();
    release_everything();
    compare_accounting("reclaim delay done");
  endtask

  // The hold that fits the maximum exactly is granted, the next one is not
  task automatic test_quota();
    status_e code;
    int      addr;
    reset_config();
    cfg_pool_max[0][POOL_LF2] = WORDS_W'(64);
    charge_expect(0, 24, "quota at the LF2 limit");
    check(held[0][POOL_LF2] == 1, "the LF2 hold that reaches the maximum is granted");
    repeat (3) @(negedge clk);
    check(vrf_charged[0][POOL_LF2] == WORDS_W'(64), "LF2 hold of VRF 0 shows 64 words");
    check(pool_charged[POOL_LF1] == WORDS_W'(16), "LF1 pool hold shows 16 words");
    charge(0, 24, code);
    check(code == STS_QUOTA && expected_code(0, 24) == STS_QUOTA, "the next /24 above the LF2 maximum is quota");
    charge_expect(1, 24, "other VRF unaffected");

    // A page taken under the hold keeps owned plus held at the limit
    alloc_block(0, POOL_LF2, 6, ALLOC_HOLD, addr);
    compare_accounting("LF2 hold moved to an owned page");
    charge(0, 24, code);
    check(code == STS_QUOTA, "the owned page counts against the maximum");
    charge_expect(0, 16, "no LF2 hold, so no LF2 quota");

    // Four LF1 pages reach a 64-word maximum exactly
    cfg_pool_max[2][POOL_LF1] = WORDS_W'(64);
    charge_expect(2, 4, "a /4 holds the four LF1 pages of the maximum");
    check(held[2][POOL_LF1] == 4, "the /4 is granted");
    charge(2, 16, code);
    check(code == STS_QUOTA, "one more LF1 page is quota");

    // Quota applies only in the pools that the hold grows
    cfg_pool_max[3][POOL_LF3] = WORDS_W'(0);
    charge(3, 25, code);
    check(code == STS_QUOTA, "a /25 with an LF3 maximum of zero is quota");
    charge_expect(3, 24, "a /24 holds no LF3 page and is not refused");
    check(held[3][POOL_LF2] == 1, "the /24 is granted");
    compare_accounting("quota");
    release_everything();
    free_everything();
    compare_accounting("quota released");
    reset_config();
  endtask

  // A grant and a release of one VRF land in the same cycle
  task automatic test_grant_with_release();
    status_e     expected;
    pool_pages_t hold;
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
    check(charge_done && charge_code == expected, "hold answered in the release cycle");
    @(negedge clk);
    charge_valid = 1'b0;
    hold = hold_pages(LEN_W'(24));
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (expected == STS_OK) begin
        held[0][pool] += longint'(hold[pool]);
      end
      held[0][pool] -= longint'(hold[pool]);
    end
    compare_accounting("grant with release");
    release_everything();
    compare_accounting("grant with release done");
  endtask

  // A grant of one VRF and a release of another land in the same cycle
  task automatic test_grant_with_other_release();
    status_e     expected;
    pool_pages_t grant_pages;
    pool_pages_t freed_pages;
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
    check(charge_done && charge_code == expected, "hold answered in the other VRF's release cycle");
    @(negedge clk);
    charge_valid = 1'b0;
    grant_pages  = hold_pages(LEN_W'(24));
    freed_pages  = hold_pages(LEN_W'(32));
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (expected == STS_OK) begin
        held[0][pool] += longint'(grant_pages[pool]);
      end
      held[1][pool] -= longint'(freed_pages[pool]);
    end
    compare_accounting("grant with another VRF's release");
    release_everything();
    compare_accounting("grant with another VRF's release done");
  endtask

  task automatic test_full();
    status_e code;
    reset_config();

    // VRF 1 holds a minimum of every LF3 page but the reserve
    cfg_pool_min[1][POOL_LF3] = WORDS_W'((usable_pages(POOL_LF3) - 1) * 64);
    charge(0, 25, code);
    check(code == STS_FULL, "hold in LF3 refused full behind another minimum");
    check(expected_code(0, 25) == STS_FULL, "model agrees on full");
    charge_expect(0, 24, "no LF3 hold, no refusal");
    charge(1, 25, code);
    check(code == STS_OK, "VRF with the minimum holds against it");
    charge_expect(1, 25, "second hold still inside the minimum");
    release_everything();
    compare_accounting("full");
    reset_config();
  endtask

  // Another VRF leaves only one-word holes
  task automatic test_dr9();
    int addr;
    int min_pages;
    reset_config();
    min_pages = 4;
    cfg_pool_min[0][POOL_LF1] = WORDS_W'(min_pages * 16);
    while (model_free_pages(
        POOL_LF1
    ) > min_pages + 1) begin
      must_take(1, POOL_LF1, 0, addr);
    end
    for (int index = blocks.size() - 1; index >= 0; index--) begin
      if (blocks[index].addr % 2 == 0) begin
        free_block(index);
      end
    end
    drain();
    compare_accounting("DR-9 holes");
    check(model_own_fit(1, POOL_LF1, 0) && !model_own_fit(1, POOL_LF1, 1), "holes of VRF 1 are one word");
    charge_expect(0, 10, "DR-9 hold of the VRF with a minimum");
    check(held[0][POOL_LF1] == 1, "DR-9 hold granted");
    must_take(0, POOL_LF1, 4, addr);
    must_take(0, POOL_LF1, 3, addr);
    must_take(0, POOL_LF1, 1, addr);
    compare_accounting("DR-9 top class");
    check(vrf_owned[0][POOL_LF1] == WORDS_W'(32), "DR-9 VRF 0 owns two pages");
    release_everything();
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
      must_take(0, POOL_LF2, 0, addr);
      must_take(1, POOL_LF2, 0, addr);
    end
    compare_accounting("interleaved words");
    check(vrf_owned[0][POOL_LF2] == WORDS_W'(held_words), "A owns exactly its words in pages");

    // C fills the pool down to the merge reserve
    while (model_free_pages(
        POOL_LF2
    ) > 1) begin
      must_take(2, POOL_LF2, 6, addr);
    end
    charge(2, 24, code);
    check(code == STS_FULL, "C is refused once only the reserve is free");

    // A deletes every route
    free_all_of(0, POOL_LF2);
    drain();
    compare_accounting("A emptied");
    check(pool_free[POOL_LF2] == WORDS_W'(held_words + 64), "A's pages and the reserve are free");
    charge_expect(0, 24, "A adds after deleting everything");
    check(held[0][POOL_LF2] == 1, "A's add is granted");
    alloc_block(0, POOL_LF2, 6, ALLOC_HOLD, addr);
    compare_accounting("A top class");
    release_everything();
    free_everything();
    compare_accounting("fragmentation done");
    reset_config();
  endtask

  // A VRF fills its maximum with one-word segments, keeps one segment a
  // page and tries to grow the rest into fresh pages
  task automatic test_rv4();
    int      addr;
    int      max_pages;
    bit      taken;
    longint  peak;
    status_e code;
    reset_config();
    max_pages = 16;
    cfg_pool_max[0][POOL_LF2] = WORDS_W'(max_pages * 64);
    peak = 0;
    fork
      begin : watch
        forever begin
          @(negedge clk);
          if (longint'(vrf_owned[0][POOL_LF2]) + longint'(vrf_charged[0][POOL_LF2]) > peak) begin
            peak = longint'(vrf_owned[0][POOL_LF2]) + longint'(vrf_charged[0][POOL_LF2]);
          end
        end
      end
      begin
        do begin
          take_block(0, POOL_LF2, 0, addr, taken);
        end while (taken);
        check(expected_code(0, 24) == STS_QUOTA, "RV-4 fill ends with the hold refused for quota");
        compare_accounting("RV-4 filled");
        check(vrf_owned[0][POOL_LF2] == WORDS_W'(max_pages * 64), "RV-4 usage reaches the maximum");

        // 63 of every 64 segments deleted
        for (int index = blocks.size() - 1; index >= 0; index--) begin
          if (blocks[index].pool == POOL_LF2 && blocks[index].addr % 64 != 0) begin
            free_block(index);
          end
        end
        drain();
        compare_accounting("RV-4 one segment a page");

        // Growth into a fresh page is refused, growth inside the own pages fits
        for (int page = 0; page < max_pages; page++) begin
          charge(0, 24, code);
          check(code == STS_QUOTA, "RV-4 a chunk that grows into a fresh page is refused for quota");
          alloc_block(0, POOL_LF2, 5, ALLOC_OWN, addr);
        end
        compare_accounting("RV-4 grown inside own pages");
        disable watch;
      end
    join
    check(peak <= longint'(max_pages) * 64, $sformatf(
          "RV-4 owned plus held peaked at %0d words, maximum %0d", peak, max_pages * 64));
    check(vrf_owned[0][POOL_LF2] == WORDS_W'(max_pages * 64), "RV-4 usage still at the maximum");
    free_everything();
    release_everything();
    compare_accounting("RV-4 done");
    reset_config();
  endtask

  // One merge step whose copy borrows the reserve, then gives it back
  task automatic lend_step(input int vrf, input int pool, input int size_class, input bit swap, input string what);
    int addr;
    int old_addr;
    int lent_addr;
    step_busy = 1'b1;
    old_addr  = blocks[find_block(vrf, pool, size_class)].addr;
    alloc_block(vrf, pool, size_class, ALLOC_RESERVE, lent_addr);
    check(model_lent[pool] && lent[pool], $sformatf("%s: the copy is in the reserve page", what));
    compare_accounting($sformatf("%s: reserve lent", what));
    free_block(find_addr(pool, old_addr));
    drain();
    compare_accounting($sformatf("%s: old block reclaimed", what));
    check(lent[pool] != swap, $sformatf("%s: the reserve %s", what, swap ? "is swapped" : "waits for the copy-back"));
    if (model_lent[pool]) begin
      // Copy-back into the freed space, then the lent block is freed
      alloc_block(vrf, pool, size_class, ALLOC_OWN, addr);
      check(addr == old_addr, $sformatf("%s: the copy-back takes the freed block", what));
      free_block(find_addr(pool, lent_addr));
      drain();
    end
    check(!lent[pool], $sformatf("%s: the reserve is home when the step ends", what));
    step_busy = 1'b0;
    compare_accounting($sformatf("%s: step done", what));
  endtask

  // The pool at its reserve, two VRFs with pages full of blocks of the class
  task automatic lend_setup(input int pool, input int size_class, input int pages);
    int addr;
    reset_config();
    for (int vrf = 0; vrf < 2; vrf++) begin
      for (int count = 0; count < pages << (PAGE_CLASS[pool] - size_class); count++) begin
        must_take(vrf, pool, size_class, addr);
      end
    end
    while (model_shared_pages(
        pool
    ) > 0) begin
      must_take(2, pool, PAGE_CLASS[pool], addr);
    end
    drain();
    compare_accounting($sformatf("pool %0d at its reserve", pool));
  endtask

  task automatic test_lend(input int pool, input int size_class);
    string what;
    what = $sformatf("pool %0d class %0d", pool, size_class);
    lend_setup(pool, size_class, 2);
    lend_step(0, pool, size_class, size_class == PAGE_CLASS[pool], $sformatf("%s first VRF", what));
    lend_step(1, pool, size_class, size_class == PAGE_CLASS[pool], $sformatf("%s second VRF", what));
    free_everything();
    release_everything();
    compare_accounting($sformatf("%s done", what));
  endtask

  // The lent page joins the VRF with its halves on the VRF's lists, when the
  // other segment of the page it frees was still in reclaim at the copy
  task automatic test_lend_adopt();
    int addr;
    int first;
    int second;
    int lent_addr;
    reset_config();
    must_take(0, POOL_LF2, 5, first);
    must_take(0, POOL_LF2, 5, second);
    while (model_shared_pages(
        POOL_LF2
    ) > 0) begin
      must_take(2, POOL_LF2, 6, addr);
    end
    drain();
    step_busy = 1'b1;
    free_block(find_addr(POOL_LF2, second));
    alloc_block(0, POOL_LF2, 4, ALLOC_RESERVE, lent_addr);
    check(lent[POOL_LF2], "adoption: the copy is in the reserve page");
    free_block(find_addr(POOL_LF2, first));
    drain();
    check(!lent[POOL_LF2], "adoption: the freed page became the reserve");
    step_busy = 1'b0;
    compare_accounting("adoption: reserve swapped");
    alloc_block(0, POOL_LF2, 5, ALLOC_OWN, addr);
    check(addr == lent_addr + 32, "adoption: the 32-word half is the VRF's own");
    alloc_block(0, POOL_LF2, 4, ALLOC_OWN, addr);
    check(addr == lent_addr + 16, "adoption: the 16-word half is the VRF's own");
    compare_accounting("adoption: halves taken");
    free_everything();
    release_everything();
    compare_accounting("adoption done");
  endtask

  // Holds move to owned pages as the merges take fresh pages
  task automatic test_hold_use();
    int addr;
    reset_config();
    charge_expect(0, 24, "hold of a /24");
    alloc_block(0, POOL_LF2, 6, ALLOC_HOLD, addr);
    compare_accounting("LF2 hold moved to an owned page");
    check(vrf_charged[0][POOL_LF2] == '0 && vrf_owned[0][POOL_LF2] == WORDS_W'(64), "LF2 held page now owned");
    alloc_block(0, POOL_C2, 0, ALLOC_HOLD, addr);
    charge_expect(0, 24, "second hold of a /24");
    alloc_block(0, POOL_C2, 0, ALLOC_HOLD, addr);
    compare_accounting("C2 own space first under a hold");
    check(vrf_charged[0][POOL_C2] == WORDS_W'(4), "C2 hold untouched when own space fits");

    // Release at retirement returns what the merges did not use
    release_pages_of(0, hold_pages(LEN_W'(24)));
    compare_accounting("first release");
    release_everything();
    compare_accounting("holds released");
    free_everything();
    compare_accounting("hold use done");
  endtask

  // A maximum lowered below usage refuses adds, and deletes go on
  task automatic test_rv5();
    int      addr;
    status_e code;
    reset_config();
    for (int count = 0; count < 4; count++) begin
      must_take(1, POOL_LF2, 6, addr);
    end
    cfg_pool_max[1][POOL_LF2] = WORDS_W'(64);
    charge(1, 24, code);
    check(code == STS_QUOTA && expected_code(1, 24) == STS_QUOTA, "RV-5 add refused for quota below usage");
    charge_expect(1, 16, "RV-5 an add that holds no LF2 page");
    lend_step(1, POOL_LF2, 6, 1'b1, "RV-5 delete below usage");
    free_everything();
    release_everything();
    compare_accounting("RV-5 done");
    reset_config();
  endtask

  // Pool filled through one VRF, then delete steps return memory
  task automatic test_dr5(input bit other_minimum);
    int      addr;
    int      granted;
    status_e code;
    string   what;
    reset_config();
    what = other_minimum ? "DR-5 with a minimum" : "DR-5";
    if (other_minimum) begin
      cfg_pool_min[1][POOL_LF3] = WORDS_W'(3 * 64);
    end

    // Holds until the pool refuses
    granted = 0;
    do begin
      status_e expected;
      expected = expected_code(0, 25);
      charge(0, 25, code);
      check(code == expected, $sformatf("%s: hold %0d gave %s, model %s", what, granted, code.name(), expected.name()));
      if (code == STS_OK) begin
        granted++;
      end
    end while (code == STS_OK && granted < 64);
    check(code == STS_FULL, $sformatf("%s: refusal is full", what));
    check(granted == usable_pages(POOL_LF3) - 1 - (other_minimum ? 3 : 0), $sformatf(
          "%s: %0d holds granted", what, granted));

    // The merges take what was held
    for (int count = 0; count < granted; count++) begin
      alloc_block(0, POOL_LF3, 6, ALLOC_HOLD, addr);
    end
    compare_accounting($sformatf("%s filled", what));

    // Delete steps copy into the reserve, then return it
    for (int step = 0; step < 4; step++) begin
      lend_step(0, POOL_LF3, 6, 1'b1, $sformatf("%s step %0d", what, step));
    end

    // Everything retires and memory returns
    release_everything();
    free_everything();
    compare_accounting($sformatf("%s emptied", what));
    check(pool_free[POOL_LF3] == WORDS_W'(LF3_WORDS), $sformatf("%s: all of LF3 is free", what));
    charge_expect(1, 25, $sformatf("%s: other VRF holds again", what));
    release_everything();
    reset_config();
  endtask

  // ===========================================================================
  // Hold requests against a refilled page return
  // ===========================================================================

  // Rule answer once the VRF's page at the address is back whole in its hold
  function automatic status_e refill_code(input int vrf, input int pool, input int addr, input int len);
    status_e code;
    int      saved[$];
    int      base;
    base = addr - addr % page_words(pool);
    for (int word = base; word < base + page_words(pool); word++) begin
      saved.push_back(holder[pool][word]);
      holder[pool][word] = -1;
    end
    held[vrf][pool]++;
    code = expected_code(vrf, LEN_W'(len));
    held[vrf][pool]--;
    foreach (saved[index]) begin
      holder[pool][base+index] = saved[index];
    end
    return code;
  endfunction

  // VRF 0 owns one LF1 page and holds two more. In the quota case its
  // maximum is these three pages. In the full case the unmet minimum of
  // VRF 1 leaves exactly the reserve and these holds free.
  task automatic refill_setup(input bit full_case, input string what, output int addr);
    status_e code;
    reset_config();
    if (!full_case) begin
      cfg_pool_max[0][POOL_LF1] = WORDS_W'(3 * page_words(POOL_LF1));
    end
    must_take(0, POOL_LF1, PAGE_CLASS[POOL_LF1], addr);
    if (full_case) begin
      cfg_pool_min[1][POOL_LF1] =
          WORDS_W'((model_free_pages(POOL_LF1) - 3 + model_owned_pages(1, POOL_LF1)) * page_words(POOL_LF1));
    end
    hold_one_page(0, POOL_LF1, code);
    hold_one_page(0, POOL_LF1, code);
    check(held[0][POOL_LF1] == 2 && model_owned_pages(0, POOL_LF1) == 1, $sformatf(
          "%s: VRF 0 owns one LF1 page and holds two", what));
    compare_accounting($sformatf("%s: set up", what));
  endtask

  // The owned page is freed whole while the refill is open, and a fourth
  // /16 of VRF 0 starts the given number of cycles into the free. The
  // offset returned is the request's first cycle less the refill's cycle.
  task automatic refill_trial(input bit full_case, input int launch, input string what, output int offset);
    int      addr;
    int      credits;
    longint  request_cycle;
    longint  credit_cycle;
    longint  held_peak;
    longint  usage_peak;
    longint  maximum;
    longint  need;
    status_e expected;
    status_e refilled;
    status_e code;

    refill_setup(full_case, what, addr);
    maximum  = longint'(cfg_pool_max[0][POOL_LF1]);
    expected = expected_code(0, 16);
    refilled = refill_code(0, POOL_LF1, addr, 16);
    check(expected == (full_case ? STS_FULL : STS_QUOTA) && refilled == expected, $sformatf(
          "%s: the rule gives %s before the return and %s after it", what, expected.name(), refilled.name()));

    // Refill open from before the free until the page is back
    @(negedge clk);
    credit_vrf             = VRF_W'(0);
    credit_valid[POOL_LF1] = 1'b1;
    credits                = 0;
    request_cycle          = -1;
    credit_cycle           = -1;
    held_peak              = 0;
    usage_peak             = 0;
    fork
      begin : watch
        forever begin
          @(posedge clk);
          if (charge_valid && request_cycle < 0) begin
            request_cycle = cycle;
          end
          if (credit[POOL_LF1]) begin
            credits++;
            credit_cycle = cycle;
          end
          if (longint'(vrf_charged[0][POOL_LF1]) > held_peak) begin
            held_peak = longint'(vrf_charged[0][POOL_LF1]);
          end
          if (longint'(vrf_owned[0][POOL_LF1]) + longint'(vrf_charged[0][POOL_LF1]) > usage_peak) begin
            usage_peak = longint'(vrf_owned[0][POOL_LF1]) + longint'(vrf_charged[0][POOL_LF1]);
          end
        end
      end
      begin
        fork
          free_block(find_addr(POOL_LF1, addr));
          begin
            repeat (launch) @(negedge clk);
            charge(0, 16, code);
          end
        join
        drain();
        disable watch;
      end
    join
    credit_valid = '0;
    held[0][POOL_LF1] += longint'(credits);
    offset = int'(request_cycle - credit_cycle);

    check(credits == 1, $sformatf("%s: the returned page is refilled once, seen %0d", what, credits));
    check(code == expected, $sformatf(
          "%s: fourth /16 at %0d cycles from the refill gave %s, model %s", what, offset, code.name(), expected.name()
          ));
    check(held_peak <= maximum && usage_peak <= maximum, $sformatf(
          "%s at %0d cycles: VRF 0 peaked at %0d held and %0d owned plus held words, maximum %0d",
          what,
          offset,
          held_peak,
          usage_peak,
          maximum
          ));

    // Free pages still cover the reserve and every VRF's claim
    need = 1;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      longint unmet;
      longint claim;
      unmet = ceil_pages(longint'(cfg_pool_min[vrf][POOL_LF1]), POOL_LF1) -
          longint'(vrf_owned[vrf][POOL_LF1]) / page_words(POOL_LF1);
      claim = longint'(vrf_charged[vrf][POOL_LF1]) / page_words(POOL_LF1);
      need += (unmet > claim) ? unmet : claim;
    end
    check(need * page_words(POOL_LF1) <= longint'(pool_free[POOL_LF1]), $sformatf(
          "%s at %0d cycles: LF1 claims %0d pages with the reserve, %0d words free",
          what,
          offset,
          need,
          pool_free[POOL_LF1]
          ));

    compare_accounting($sformatf("%s at %0d cycles: page refilled", what, offset));
    release_everything();
    reset_config();
    compare_accounting($sformatf("%s at %0d cycles: done", what, offset));
  endtask

  // A hold whose pipeline meets a refilled page return counts that page
  // once, whatever the cycle. The first trial measures where the refill
  // lands and sets the launch of the others.
  task automatic test_refill_overlap(input bit full_case);
    int    ahead;
    int    offset;
    string what;
    what = full_case ? "refill against full" : "refill against quota";
    refill_trial(full_case, 0, what, ahead);
    $display("%s: a request started with the free is %0d cycles from the refill", what, ahead);
    for (int target = -3; target <= 3; target++) begin
      refill_trial(full_case, target - ahead, what, offset);
      check(offset == target, $sformatf("%s: request at %0d cycles from the refill, aimed at %0d", what, offset, target
            ));
    end
  endtask

  // ===========================================================================
  // Random sequences
  // ===========================================================================

  task automatic test_random(input int ops);
    int addr;
    bit taken;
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
        take_block(vrf, pool, size, addr, taken);
      end

      // Accounting and holds at quiet points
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
          if ($urandom_range(2) == 0) begin
            pool_pages_t pages;
            for (int pool = 0; pool < NUM_POOLS; pool++) begin
              pages[pool] = HOLD_W'($urandom_range((held[vrf][pool] > 63) ? 63 : int'(held[vrf][pool])));
            end
            release_pages_of(vrf, pages);
          end else begin
            charge_expect(vrf, len, $sformatf("random op %0d", op));
          end
        end
      end
    end
    free_everything();
    release_everything();
    reset_config();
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
        last_vrf[pool][word] = -1;
      end
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        held[vrf][pool] = 0;
      end
      reserve_page[pool] = RESERVED_PAGES[pool];
      model_lent[pool]   = 1'b0;
      lent_vrf[pool]     = 0;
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
    credit_valid  = '0;
    credit_vrf    = '0;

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
    test_rv4();
    test_hold_use();
    test_lend(POOL_C2, 2);
    test_lend(POOL_LF1, 4);
    test_lend(POOL_LF2, 6);
    test_lend(POOL_LF3, 6);
    test_lend(POOL_LF2, 3);
    test_lend(POOL_LF3, 0);
    test_lend_adopt();
    test_rv5();
    test_dr5(1'b0);
    test_dr5(1'b1);
    test_refill_overlap(1'b0);
    test_refill_overlap(1'b1);
    test_random(RANDOM_OPS);
    finish();
  end

endmodule
