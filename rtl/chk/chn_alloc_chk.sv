// =============================================================================
// chn_alloc_chk.sv : allocator protocol, ownership and accounting checks
// =============================================================================

module chn_alloc_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16,
    parameter int unsigned POOLS = NUM_POOLS,
    parameter logic [POOLS-1:0][31:0] POOL_WORDS = {32'd16384, 32'd16384, 32'd32768, 32'd16384, 32'd16384},
    parameter logic [POOLS-1:0][CLASS_W-1:0] POOL_CLASS = POOL_TOP,
    parameter int unsigned RECLAIM_DEPTH = 8,
    parameter int unsigned RECLAIM_CYCLES = RECLAIM_DELAY,
    parameter bit PAGE_QUOTA = 1'b0,
    parameter int unsigned CHARGE_LEN_W = LEN_W,
    parameter int unsigned HOLD_PAGES_W = HOLD_W,
    parameter int unsigned COUNT_W = WORDS_W,
    parameter int unsigned POOL_SEL_W = POOL_ID_W,
    parameter int unsigned LIMIT_W = NUM_POOLS * WORDS_W,
    parameter int unsigned AGE_W = $clog2(RECLAIM_CYCLES + 1),
    parameter int unsigned RECLAIM_COUNT_W = $clog2(RECLAIM_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Limits of every VRF, a word count per pool or one fraction of all pools
    input logic [MAX_VRF-1:0][LIMIT_W-1:0] cfg_pool_min,
    input logic [MAX_VRF-1:0][LIMIT_W-1:0] cfg_pool_max,

    input logic                                         upd_alloc_charge_valid,
    input logic    [       VRF_W-1:0]                   upd_alloc_charge_vrf,
    input logic    [CHARGE_LEN_W-1:0]                   upd_alloc_charge_len,
    input logic                                         charge_accept,
    input logic                                         charge_snapshot,
    input logic                                         alloc_upd_charge_done,
    input status_e                                      alloc_upd_charge_code,
    input logic                                         merge_alloc_release_valid,
    input logic    [       VRF_W-1:0]                   merge_alloc_release_vrf,
    input logic    [       POOLS-1:0][HOLD_PAGES_W-1:0] merge_alloc_release_pages,

    input logic                          merge_alloc_req_valid,
    input logic                          alloc_merge_req_ready,
    input logic        [      VRF_W-1:0] merge_alloc_req_vrf,
    input logic        [ POOL_SEL_W-1:0] merge_alloc_req_pool,
    input logic        [    CLASS_W-1:0] merge_alloc_req_class,
    input alloc_mode_e                   merge_alloc_req_mode,
    input logic                          alloc_merge_rsp_valid,
    input logic        [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input logic                          alloc_merge_rsp_page,
    input logic                          alloc_merge_rsp_lent,
    input logic        [      POOLS-1:0] alloc_merge_lent,
    input logic                          alloc_merge_quiet,
    input logic                          merge_alloc_free_valid,
    input logic                          alloc_merge_free_ready,
    input logic        [      VRF_W-1:0] merge_alloc_free_vrf,
    input logic        [ POOL_SEL_W-1:0] merge_alloc_free_pool,
    input logic        [    CLASS_W-1:0] merge_alloc_free_class,
    input logic        [POOL_ADDR_W-1:0] merge_alloc_free_addr,

    // High while the merge engine has a step in progress
    input logic merge_step_busy,

    // Status counts, in words or with the page quota in pages
    input logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] alloc_regs_vrf_live,
    input logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] alloc_regs_vrf_charged,
    input logic [  POOLS-1:0][COUNT_W-1:0]              alloc_regs_pool_free,
    input logic [  POOLS-1:0][WORDS_W-1:0]              alloc_regs_pool_live,
    input logic [  POOLS-1:0][COUNT_W-1:0]              alloc_regs_pool_charged,

    // Reclaim queue
    input logic                       reclaim_pop,
    input logic [          AGE_W-1:0] reclaim_age,
    input logic [RECLAIM_COUNT_W-1:0] reclaim_count,

    // Reasons of a full answer, one cycle before it, read only by the page
    // quota's cover points
    /* verilator lint_off UNUSEDSIGNAL */
    input logic charge_held_excess,
    input logic charge_pool_full
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ===========================================================================
  // Bounds
  // ===========================================================================

  function automatic int unsigned largest_pool();
    int unsigned words;
    words = 0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      words = (POOL_WORDS[pool] > words) ? POOL_WORDS[pool] : words;
    end
    return words;
  endfunction

  localparam int unsigned MAX_WORDS = largest_pool();
  localparam int unsigned CHARGE_BOUND = 12;

  // A free takes at most 4 cycles a class to join, one to return the page
  // and one a class to adopt a lent page, 32 in all, and an allocation at
  // most 12. Both are rounded up to 40.
  localparam int unsigned FREE_OP_CYCLES = 40;

  // Longest wait of an allocation whose memory is in the reclaim queue or
  // the free lists when it is accepted (434 cycles in the IPv4 engine)
  localparam int unsigned ALLOC_BOUND = RECLAIM_CYCLES + (RECLAIM_DEPTH + 2) * FREE_OP_CYCLES;

  // Largest hold and largest release of one entry, in pages
  localparam int unsigned MAX_HOLD = 32;
  localparam int unsigned MAX_RELEASE = (1 << HOLD_PAGES_W) - 1;
  localparam int unsigned INIT_BOUND = MAX_WORDS + 16;

  function automatic int unsigned page_words(input int unsigned pool);
    return 1 << POOL_CLASS[pool];
  endfunction

  function automatic int unsigned pool_pages(input int unsigned pool);
    return POOL_WORDS[pool] >> POOL_CLASS[pool];
  endfunction

  // Counts of one page in the status ports
  function automatic longint page_counts(input int unsigned pool);
    return PAGE_QUOTA ? 1 : longint'(page_words(pool));
  endfunction

  // ===========================================================================
  // Shadow of handed-out blocks
  // ===========================================================================

  localparam longint NEVER = -1;

  typedef struct packed {
    logic [VRF_W-1:0]      vrf;
    logic [POOL_SEL_W-1:0] pool;
    logic [CLASS_W-1:0]    size_class;
    alloc_mode_e           mode;
  } request_t;

  typedef struct packed {
    logic [VRF_W-1:0]       vrf;
    logic [POOL_SEL_W-1:0]  pool;
    logic [CLASS_W-1:0]     size_class;
    logic [POOL_ADDR_W-1:0] addr;
  } free_t;

  longint unsigned             cycle;
  logic                        in_use      [POOLS] [MAX_WORDS];
  logic            [VRF_W-1:0] user_vrf    [POOLS] [MAX_WORDS];
  longint                      freed_at    [POOLS] [MAX_WORDS];
  longint                      free_stamps [    $];
  int unsigned                 outstanding;
  request_t                    open_req;
  request_t                    request;
  free_t                       free;

  logic                        alloc_fire;
  logic                        free_fire;

  assign alloc_fire = merge_alloc_req_valid && alloc_merge_req_ready;
  assign free_fire  = merge_alloc_free_valid && alloc_merge_free_ready;
  assign request    = '{merge_alloc_req_vrf, merge_alloc_req_pool, merge_alloc_req_class, merge_alloc_req_mode};
  assign free       = '{merge_alloc_free_vrf, merge_alloc_free_pool, merge_alloc_free_class, merge_alloc_free_addr};

  function automatic int unsigned block_words(input int unsigned pool, input logic [CLASS_W-1:0] size_class);
    int unsigned size;
    size = (size_class > POOL_CLASS[pool]) ? int'(POOL_CLASS[pool]) : int'(size_class);
    return 1 << size;
  endfunction

  // Response checks against the shadow
  logic rsp_misplaced;
  logic rsp_owned;
  logic rsp_early;
  logic rsp_foreign;
  logic rsp_page_used;
  logic rsp_mode_bad;

  always_comb begin
    int unsigned pool;
    int unsigned words;
    int unsigned page_size;
    int unsigned page_base;
    pool          = int'(open_req.pool);
    words         = 0;
    page_size     = 0;
    page_base     = 0;
    rsp_misplaced = 1'b0;
    rsp_owned     = 1'b0;
    rsp_early     = 1'b0;
    rsp_foreign   = 1'b0;
    rsp_page_used = 1'b0;
    rsp_mode_bad  = 1'b0;
    if (alloc_merge_rsp_valid && pool < POOLS) begin
      words = block_words(pool, open_req.size_class);
      page_size = page_words(pool);
      page_base = int'(alloc_merge_rsp_addr) & ~(page_size - 1);
      rsp_misplaced = (int'(alloc_merge_rsp_addr) % words != 0)
                      || (int'(alloc_merge_rsp_addr) + words > POOL_WORDS[pool])
                      || (pool == 0 && int'(alloc_merge_rsp_addr) < page_size);
      if (!rsp_misplaced) begin
        for (int unsigned word = 0; word < words; word++) begin
          if (in_use[pool][int'(alloc_merge_rsp_addr)+word]) begin
            rsp_owned = 1'b1;
          end
          if (freed_at[pool][int'(alloc_merge_rsp_addr)+word] != NEVER
              && longint'(cycle) - freed_at[pool][int'(alloc_merge_rsp_addr)+word] < longint'(RECLAIM_CYCLES)) begin
            rsp_early = 1'b1;
          end
        end
        for (int unsigned word = 0; word < page_size; word++) begin
          if (in_use[pool][page_base+word] && user_vrf[pool][page_base+word] != open_req.vrf) begin
            rsp_foreign = 1'b1;
          end
          if (in_use[pool][page_base+word] && (alloc_merge_rsp_page || alloc_merge_rsp_lent)) begin
            rsp_page_used = 1'b1;
          end
        end
      end

      // A fresh page only under a hold, the reserve only for a delete or a
      // used-up hold, and a lent block at the reserve's base
      if (alloc_merge_rsp_page) begin
        rsp_mode_bad = (open_req.mode != ALLOC_HOLD) || alloc_merge_rsp_lent;
      end
      if (alloc_merge_rsp_lent) begin
        rsp_mode_bad = (open_req.mode != ALLOC_RESERVE) || (page_base != int'(alloc_merge_rsp_addr))
                       || !alloc_merge_lent[pool];
      end
    end
  end

  // Free checks against the shadow
  logic free_unowned;

  always_comb begin
    int unsigned pool;
    int unsigned words;
    pool         = int'(free.pool);
    words        = 0;
    free_unowned = 1'b0;
    if (free_fire && pool < POOLS) begin
      words = block_words(pool, free.size_class);
      if (int'(free.addr) % words != 0 || int'(free.addr) + words > POOL_WORDS[pool]) begin
        free_unowned = 1'b1;
      end else begin
        for (int unsigned word = 0; word < words; word++) begin
          if (!in_use[pool][int'(free.addr)+word] || user_vrf[pool][int'(free.addr)+word] != free.vrf) begin
            free_unowned = 1'b1;
          end
        end
      end
    end
  end

  // Reclaim order follows free order
  logic reclaim_early;

  always_comb begin
    reclaim_early = 1'b0;
    if (reclaim_pop && free_stamps.size() != 0) begin
      reclaim_early = longint'(cycle) - free_stamps[0] < longint'(RECLAIM_CYCLES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      outstanding <= 0;
      open_req    <= '0;
      free_stamps.delete();
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        for (int unsigned word = 0; word < MAX_WORDS; word++) begin
          in_use[pool][word]   <= 1'b0;
          user_vrf[pool][word] <= '0;
          freed_at[pool][word] <= NEVER;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (alloc_fire) begin
        open_req <= request;
      end
      outstanding <= outstanding + int'(alloc_fire) - int'(alloc_merge_rsp_valid);
      if (alloc_merge_rsp_valid && !rsp_misplaced && int'(open_req.pool) < POOLS) begin
        for (int unsigned word = 0; word < block_words(int'(open_req.pool), open_req.size_class); word++) begin
          in_use[open_req.pool][int'(alloc_merge_rsp_addr)+word]   <= 1'b1;
          user_vrf[open_req.pool][int'(alloc_merge_rsp_addr)+word] <= open_req.vrf;
        end
      end
      if (free_fire && !free_unowned && int'(free.pool) < POOLS) begin
        for (int unsigned word = 0; word < block_words(int'(free.pool), free.size_class); word++) begin
          in_use[free.pool][int'(free.addr)+word]   <= 1'b0;
          freed_at[free.pool][int'(free.addr)+word] <= longint'(cycle);
        end
      end
      if (reclaim_pop && free_stamps.size() != 0) begin
        void'(free_stamps.pop_front());
      end
      if (free_fire) begin
        free_stamps.push_back(longint'(cycle));
      end
    end
  end

  // ===========================================================================
  // Accounting sums
  // ===========================================================================

  // A lent reserve page belongs to no VRF and is not free
  logic [POOLS-1:0] pages_balance;
  logic [POOLS-1:0] live_within_owned;
  logic [POOLS-1:0] charged_sum;

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      longint owned;
      longint charged;
      longint usable;
      longint lent;
      owned   = 0;
      charged = 0;
      for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
        owned += longint'(alloc_regs_vrf_live[vrf][pool]);
        charged += longint'(alloc_regs_vrf_charged[vrf][pool]);
      end
      lent = alloc_merge_lent[pool] ? page_counts(pool) : 0;
      usable = longint'(pool_pages(pool)) * page_counts(pool) - ((pool == 0) ? page_counts(0) : 0);
      pages_balance[pool] = (owned + longint'(alloc_regs_pool_free[pool]) + lent == usable);
      live_within_owned[pool] = (longint'(alloc_regs_pool_live[pool]) <=
                                 (owned + lent) * longint'(page_words(pool)) / page_counts(pool));
      charged_sum[pool] = (charged == longint'(alloc_regs_pool_charged[pool]));
    end
  end

  // ===========================================================================
  // Limits
  // ===========================================================================

  // Minimum in pages and maximum in status counts of every VRF. The page
  // quota gives both as fractions of every pool in 1/256 steps, written from
  // the specification's formula.
  localparam longint FRACTION_ONE = 256;

  longint min_pages [MAX_VRF][POOLS];
  longint max_counts[MAX_VRF][POOLS];

  if (PAGE_QUOTA) begin : g_fraction_limits
    always_comb begin
      for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          longint minimum;
          longint maximum;
          longint kept;
          minimum = (longint'(cfg_pool_min[vrf]) > FRACTION_ONE) ? FRACTION_ONE : longint'(cfg_pool_min[vrf]);
          maximum = (longint'(cfg_pool_max[vrf]) > FRACTION_ONE) ? FRACTION_ONE : longint'(cfg_pool_max[vrf]);
          kept = (pool == 0) ? 2 : 1;
          min_pages[vrf][pool] = (minimum * (longint'(pool_pages(pool)) - kept)) / FRACTION_ONE;
          max_counts[vrf][pool] = (maximum * longint'(pool_pages(pool))) / FRACTION_ONE;
        end
      end
    end
  end else begin : g_word_limits
    always_comb begin
      for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          min_pages[vrf][pool] = (longint'(cfg_pool_min[vrf][pool*WORDS_W+:WORDS_W]) + longint'(page_words(pool)) - 1) /
              longint'(page_words(pool));
          max_counts[vrf][pool] = longint'(cfg_pool_max[vrf][pool*WORDS_W+:WORDS_W]);
        end
      end
    end
  end

  // ===========================================================================
  // Holds and the maximum
  // ===========================================================================

  // The maximum in effect is the one the hold check read: the page quota
  // reads it when the request is taken, the word quota a cycle later
  logic   [CHARGE_LEN_W-1:0] request_len;
  logic   [       VRF_W-1:0] request_vrf;
  longint                    request_max [POOLS];
  longint                    request_hold[POOLS];

  // The hold of a length, from the specification's table
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      request_hold[pool] = 0;
      if (pool == 0 && request_len >= 1 && request_len <= 5) begin
        request_hold[pool] = longint'(1) << (6 - int'(request_len));
      end else if (pool == 0 && request_len >= 6) begin
        request_hold[pool] = 1;
      end else if (pool != 0 && request_len > 16 && (int'(request_len) + 7) / 8 - 1 >= (pool + 3) / 2) begin
        request_hold[pool] = 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_len <= '0;
      request_vrf <= '0;
      request_max <= '{default: 0};
    end else begin
      if (charge_accept) begin
        request_len <= upd_alloc_charge_len;
        request_vrf <= upd_alloc_charge_vrf;
      end
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (PAGE_QUOTA && charge_accept) begin
          request_max[pool] <= max_counts[upd_alloc_charge_vrf][pool];
        end else if (!PAGE_QUOTA && charge_snapshot) begin
          request_max[pool] <= max_counts[request_vrf][pool];
        end
      end
    end
  end

  // Owned plus held pages with the new hold, in the pools it grows. A release
  // or a page return after the check only lowers the sum, and a page taken
  // under a hold leaves it unchanged.
  logic grant_above_max;
  logic release_above_held;

  always_comb begin
    grant_above_max    = 1'b0;
    release_above_held = 1'b0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (request_hold[pool] != 0 && int'(request_vrf) < NUM_VRF
          && longint'(alloc_regs_vrf_live[request_vrf][pool]) + longint'(alloc_regs_vrf_charged[request_vrf][pool])
             + request_hold[pool] * page_counts(
              pool
          ) > request_max[pool]) begin
        grant_above_max = 1'b1;
      end
      if (merge_alloc_release_valid && int'(merge_alloc_release_vrf) < NUM_VRF
          && longint'(merge_alloc_release_pages[pool]) * page_counts(
              pool
          ) > longint'(alloc_regs_vrf_charged[merge_alloc_release_vrf][pool])) begin
        release_above_held = 1'b1;
      end
    end
  end

  // The code of a charge by the specification's rule, from the counts of the
  // cycle in which the charge reads them. The word quota counts holds in the
  // quota, the page quota answers an excess from holds with full.
  status_e expected_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_code_q <= STS_OK;
    end else if (charge_snapshot) begin
      bit quota;
      bit full;
      quota = (int'(request_vrf) >= NUM_VRF);
      full  = 1'b0;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        longint maximum;
        longint owned;
        longint held;
        longint claims;
        longint free_now;
        if (request_hold[pool] == 0 || int'(request_vrf) >= NUM_VRF) continue;
        maximum = PAGE_QUOTA ? request_max[pool] : max_counts[request_vrf][pool];
        owned   = longint'(alloc_regs_vrf_live[request_vrf][pool]);
        held    = longint'(alloc_regs_vrf_charged[request_vrf][pool]);
        if (owned + (PAGE_QUOTA ? 0 : held) + request_hold[pool] * page_counts(pool) > maximum) begin
          quota = 1'b1;
        end
        if (owned + held + request_hold[pool] * page_counts(pool) > maximum) begin
          full = 1'b1;
        end
        claims = 0;
        for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
          longint held_after;
          longint unmet;
          held_after = longint'(alloc_regs_vrf_charged[vrf][pool]) / page_counts(pool) +
              ((vrf == int'(request_vrf)) ? request_hold[pool] : 0);
          unmet = min_pages[vrf][pool] - longint'(alloc_regs_vrf_live[vrf][pool]) / page_counts(pool);
          if (unmet < 0) unmet = 0;
          claims += (held_after > unmet) ? held_after : unmet;
        end
        free_now = longint'(alloc_regs_pool_free[pool]) / page_counts(pool) +
            ((PAGE_QUOTA && alloc_merge_lent[pool]) ? 1 : 0);
        if (free_now < 1 + claims) full = 1'b1;
      end
      expected_code_q <= quota ? STS_QUOTA : (full ? STS_FULL : STS_OK);
    end
  end

  // Owned pages move by one page a cycle and held pages by at most one hold
  // and one refilled page up or one release and one taken page down, so a
  // count that wraps below zero shows as a jump
  logic [MAX_VRF-1:0][POOLS-1:0][COUNT_W-1:0] live_last;
  logic [MAX_VRF-1:0][POOLS-1:0][COUNT_W-1:0] charged_last;
  logic                                       owned_wrapped;
  logic                                       held_wrapped;

  always_ff @(posedge clk) begin
    live_last    <= alloc_regs_vrf_live;
    charged_last <= alloc_regs_vrf_charged;
  end

  always_comb begin
    owned_wrapped = 1'b0;
    held_wrapped  = 1'b0;
    for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        longint owned_step;
        longint held_step;
        owned_step = longint'(alloc_regs_vrf_live[vrf][pool]) - longint'(live_last[vrf][pool]);
        held_step  = longint'(alloc_regs_vrf_charged[vrf][pool]) - longint'(charged_last[vrf][pool]);
        if (owned_step != 0 && owned_step != page_counts(pool) && owned_step != -page_counts(pool)) begin
          owned_wrapped = 1'b1;
        end
        if (held_step > (longint'(MAX_HOLD) + 1) * page_counts(
                pool
            ) || held_step < -(longint'(MAX_RELEASE) + 1) * page_counts(
                pool
            )) begin
          held_wrapped = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  default clocking cb @(posedge clk);
  endclocking

  // Properties are disabled through a flop, so rst_n stays an asynchronous
  // reset only, as lint expects
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default disable iff (!checking_q);

  // Initialization
  a_init_stays :
  assert property (init_done |=> init_done);
  a_init_bound :
  assert property (cycle >= longint'(INIT_BOUND) |-> init_done);
  a_init_quiet :
  assert property (!init_done |-> !alloc_merge_req_ready && !alloc_merge_free_ready);

  // Handshakes
  a_req_hold :
  assert property (merge_alloc_req_valid && !alloc_merge_req_ready |=> merge_alloc_req_valid && $stable(request));
  a_free_hold :
  assert property (merge_alloc_free_valid && !alloc_merge_free_ready |=> merge_alloc_free_valid && $stable(free));
  a_req_legal :
  assert property (alloc_fire |-> int'(request.pool) < POOLS
                                && int'(request.vrf) < NUM_VRF
                                && request.size_class <= POOL_CLASS[request.pool]);
  a_free_legal :
  assert property (free_fire |-> int'(free.pool) < POOLS
                                 && int'(free.vrf) < NUM_VRF
                                 && free.size_class <= POOL_CLASS[free.pool]);
  a_rsp_requested :
  assert property (alloc_merge_rsp_valid |-> outstanding == 1);
  a_one_outstanding :
  assert property (outstanding != 0 && !alloc_merge_rsp_valid |-> !alloc_merge_req_ready);

  // No allocation failure while the guarantees hold
  a_alloc_answered :
  assert property (alloc_fire |-> ##[1:ALLOC_BOUND] alloc_merge_rsp_valid);

  // No block owned twice, nothing reused before its reclaim delay
  a_rsp_in_pool :
  assert property (alloc_merge_rsp_valid |-> !rsp_misplaced);
  a_rsp_not_owned :
  assert property (alloc_merge_rsp_valid |-> !rsp_owned);
  a_rsp_reclaimed :
  assert property (alloc_merge_rsp_valid |-> !rsp_early);
  a_rsp_own_page :
  assert property (alloc_merge_rsp_valid |-> !rsp_foreign);
  a_rsp_whole_page :
  assert property (alloc_merge_rsp_valid |-> !rsp_page_used);
  a_rsp_mode :
  assert property (alloc_merge_rsp_valid |-> !rsp_mode_bad);
  a_free_owned :
  assert property (free_fire |-> !free_unowned);
  a_reclaim_delay :
  assert property (reclaim_pop |-> reclaim_age >= AGE_W'(RECLAIM_CYCLES) && !reclaim_early);
  a_reclaim_full :
  assert property (reclaim_count == RECLAIM_COUNT_W'(RECLAIM_DEPTH) |-> !alloc_merge_free_ready);

  // Charges
  logic charge_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_open <= 1'b0;
    end else if (upd_alloc_charge_valid) begin
      charge_open <= 1'b1;
    end else if (alloc_upd_charge_done) begin
      charge_open <= 1'b0;
    end
  end

  a_charge_pulse :
  assert property (alloc_upd_charge_done |=> !alloc_upd_charge_done);
  a_charge_answered :
  assert property (alloc_upd_charge_done |-> charge_open);
  a_charge_code :
  assert property (alloc_upd_charge_done |-> alloc_upd_charge_code inside {STS_OK, STS_QUOTA, STS_FULL});
  a_charge_bound :
  assert property ($rose(upd_alloc_charge_valid) |-> ##[1:CHARGE_BOUND] alloc_upd_charge_done);
  a_release_vrf :
  assert property (merge_alloc_release_valid |-> int'(merge_alloc_release_vrf) < NUM_VRF);
  a_charge_vrf :
  assert property (upd_alloc_charge_valid |-> int'(upd_alloc_charge_vrf) < NUM_VRF);
  a_charge_rule :
  assert property (alloc_upd_charge_done |-> alloc_upd_charge_code == expected_code_q);

  // No grant above the maximum in effect, no count below zero
  a_grant_within_max :
  assert property (alloc_upd_charge_done && alloc_upd_charge_code == STS_OK |-> !grant_above_max);
  a_release_within_held :
  assert property (merge_alloc_release_valid |-> !release_above_held);
  a_owned_no_wrap :
  assert property (init_done && $past(init_done) |-> !owned_wrapped);
  a_held_no_wrap :
  assert property (!held_wrapped);

  // The reserve is home whenever no merge step is running
  a_reserve_home :
  assert property (!merge_step_busy |-> alloc_merge_lent == '0);
  a_quiet :
  assert property (alloc_merge_quiet |-> reclaim_count == '0);

  // Accounting
  a_pages_balance :
  assert property (init_done |-> &pages_balance);
  a_live_owned :
  assert property (init_done |-> &live_within_owned);
  a_charged_sum :
  assert property (&charged_sum);

  // Cover points
  logic max_below_live;

  always_comb begin
    max_below_live = 1'b0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        max_below_live |= max_counts[vrf][pool] < longint'(alloc_regs_vrf_live[vrf][pool]);
      end
    end
  end

  c_reserve_lend :
  cover property (alloc_merge_rsp_valid && alloc_merge_rsp_lent);

  c_hold_release :
  cover property (merge_alloc_release_valid && merge_alloc_release_pages != '0);

  c_reclaim :
  cover property (reclaim_pop);

  c_max_below_usage :
  cover property (init_done && max_below_live);

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Only the IPv6 engine's allocator counts quota in pages, so the IPv4 runs
  // carry none of these points
  if (PAGE_QUOTA) begin : g_lpm6
    logic charge_full;

    assign charge_full = alloc_upd_charge_done && alloc_upd_charge_code == STS_FULL;

    // Charges and holds
    c6_quota :
    cover property (alloc_upd_charge_done && alloc_upd_charge_code == STS_QUOTA);

    c6_full_from_holds :
    cover property (charge_full && $past(charge_held_excess));

    c6_full_from_pool :
    cover property (charge_full && $past(charge_pool_full));

    c6_hold_page :
    cover property (alloc_merge_rsp_valid && alloc_merge_rsp_page);

    c6_hold_release :
    cover property (merge_alloc_release_valid && merge_alloc_release_pages != '0);

    // Merge reserve, lent and home again
    c6_reserve_lend :
    cover property (alloc_merge_rsp_valid && alloc_merge_rsp_lent);

    c6_reserve_home :
    cover property (($past(alloc_merge_lent) & ~alloc_merge_lent) != '0);

    c6_reclaim :
    cover property (reclaim_pop);

    c6_max_below_usage :
    cover property (init_done && max_below_live);
  end

endmodule
