// =============================================================================
// chn_alloc_chk.sv : allocator protocol, ownership and accounting checks
// =============================================================================

module chn_alloc_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF       = 16,
    parameter int unsigned LF1_WORDS     = 16384,
    parameter int unsigned C2_WORDS      = 16384,
    parameter int unsigned LF2_WORDS     = 32768,
    parameter int unsigned C3_WORDS      = 16384,
    parameter int unsigned LF3_WORDS     = 16384,
    parameter int unsigned RECLAIM_DEPTH = 8,
    parameter int unsigned AGE_W         = $clog2(RECLAIM_DELAY + 1),
    parameter int unsigned COUNT_W       = $clog2(RECLAIM_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] cfg_pool_max,

    input logic                    upd_alloc_charge_valid,
    input logic        [VRF_W-1:0] upd_alloc_charge_vrf,
    input logic        [LEN_W-1:0] upd_alloc_charge_len,
    input logic                    charge_accept,
    input logic                    alloc_upd_charge_done,
    input status_e                 alloc_upd_charge_code,
    input logic                    merge_alloc_release_valid,
    input logic        [VRF_W-1:0] merge_alloc_release_vrf,
    input pool_pages_t             merge_alloc_release_pages,

    input logic                         merge_alloc_req_valid,
    input logic                         alloc_merge_req_ready,
    input alloc_req_t                   merge_alloc_req,
    input logic                         alloc_merge_rsp_valid,
    input logic       [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input logic                         alloc_merge_rsp_page,
    input logic                         alloc_merge_rsp_lent,
    input logic       [  NUM_POOLS-1:0] alloc_merge_lent,
    input logic                         alloc_merge_quiet,
    input logic                         merge_alloc_free_valid,
    input logic                         alloc_merge_free_ready,
    input free_req_t                    merge_alloc_free,

    // High while the merge engine has a step in progress
    input logic merge_step_busy,

    input logic        [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_live,
    input logic        [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_charged,
    input pool_words_t                                           alloc_regs_pool_free,
    input pool_words_t                                           alloc_regs_pool_live,
    input pool_words_t                                           alloc_regs_pool_charged,

    // Reclaim queue
    input logic               reclaim_pop,
    input logic [  AGE_W-1:0] reclaim_age,
    input logic [COUNT_W-1:0] reclaim_count
);

  // ===========================================================================
  // Bounds
  // ===========================================================================

  function automatic int unsigned max_words(input int unsigned first, input int unsigned second);
    return (first > second) ? first : second;
  endfunction

  localparam int unsigned PAGE_CLASS[NUM_POOLS] = '{4, 2, 6, 2, 6};
  localparam int unsigned POOL_WORDS[NUM_POOLS] = '{LF1_WORDS, C2_WORDS, LF2_WORDS, C3_WORDS, LF3_WORDS};
  localparam int unsigned MAX_WORDS = max_words(
      LF1_WORDS, max_words(C2_WORDS, max_words(LF2_WORDS, max_words(C3_WORDS, LF3_WORDS)))
  );
  localparam int unsigned CHARGE_BOUND = 12;

  // A free takes at most 4 cycles a class to join, one to return the page
  // and one a class to adopt a lent page, 32 in all, and an allocation at
  // most 12. Both are rounded up to 40.
  localparam int unsigned FREE_OP_CYCLES = 40;

  // Longest wait of an allocation whose memory is in the reclaim queue or
  // the free lists when it is accepted (434 cycles)
  localparam int unsigned ALLOC_BOUND = RECLAIM_DELAY + (RECLAIM_DEPTH + 2) * FREE_OP_CYCLES;

  // Largest hold and largest release of one entry, in pages
  localparam int unsigned MAX_HOLD = 32;
  localparam int unsigned MAX_RELEASE = (1 << HOLD_W) - 1;
  localparam int unsigned INIT_BOUND = MAX_WORDS + 16;

  // ===========================================================================
  // Shadow of handed-out blocks
  // ===========================================================================

  localparam longint NEVER = -1;

  longint unsigned             cycle;
  logic                        in_use      [NUM_POOLS] [MAX_WORDS];
  logic            [VRF_W-1:0] user_vrf    [NUM_POOLS] [MAX_WORDS];
  longint                      freed_at    [NUM_POOLS] [MAX_WORDS];
  longint                      free_stamps [        $];
  int unsigned                 outstanding;
  // verilator lint_off UNUSEDSIGNAL
  alloc_req_t                  open_req;
  // verilator lint_on UNUSEDSIGNAL

  logic                        alloc_fire;
  logic                        free_fire;

  assign alloc_fire = merge_alloc_req_valid && alloc_merge_req_ready;
  assign free_fire  = merge_alloc_free_valid && alloc_merge_free_ready;

  function automatic int unsigned block_words(input pool_e pool, input logic [CLASS_W-1:0] size_class);
    int unsigned size;
    size = (int'(size_class) > PAGE_CLASS[pool]) ? PAGE_CLASS[pool] : int'(size_class);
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
    int unsigned words;
    int unsigned page_words;
    int unsigned page_base;
    words         = 0;
    page_words    = 0;
    page_base     = 0;
    rsp_misplaced = 1'b0;
    rsp_owned     = 1'b0;
    rsp_early     = 1'b0;
    rsp_foreign   = 1'b0;
    rsp_page_used = 1'b0;
    rsp_mode_bad  = 1'b0;
    if (alloc_merge_rsp_valid && open_req.pool <= POOL_LF3) begin
      words = block_words(open_req.pool, open_req.size_class);
      page_words = 1 << PAGE_CLASS[open_req.pool];
      page_base = int'(alloc_merge_rsp_addr) & ~(page_words - 1);
      rsp_misplaced = (int'(alloc_merge_rsp_addr) % words != 0)
                      || (int'(alloc_merge_rsp_addr) + words > POOL_WORDS[open_req.pool])
                      || (open_req.pool == POOL_LF1 && int'(alloc_merge_rsp_addr) < page_words);
      if (!rsp_misplaced) begin
        for (int unsigned word = 0; word < words; word++) begin
          if (in_use[open_req.pool][int'(alloc_merge_rsp_addr)+word]) begin
            rsp_owned = 1'b1;
          end
          if (freed_at[open_req.pool][int'(alloc_merge_rsp_addr)+word] != NEVER
              && longint'(cycle) - freed_at[open_req.pool][int'(alloc_merge_rsp_addr)+word] < longint'(RECLAIM_DELAY)) begin
            rsp_early = 1'b1;
          end
        end
        for (int unsigned word = 0; word < page_words; word++) begin
          if (in_use[open_req.pool][page_base+word] && user_vrf[open_req.pool][page_base+word] != open_req.vrf) begin
            rsp_foreign = 1'b1;
          end
          if (in_use[open_req.pool][page_base+word] && (alloc_merge_rsp_page || alloc_merge_rsp_lent)) begin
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
                       || !alloc_merge_lent[open_req.pool];
      end
    end
  end

  // Free checks against the shadow
  logic free_unowned;

  always_comb begin
    int unsigned words;
    words        = 0;
    free_unowned = 1'b0;
    if (free_fire && merge_alloc_free.pool <= POOL_LF3) begin
      words = block_words(merge_alloc_free.pool, merge_alloc_free.size_class);
      if (int'(merge_alloc_free.addr) % words != 0 || int'(merge_alloc_free.addr) + words > POOL_WORDS[merge_alloc_free.pool]) begin
        free_unowned = 1'b1;
      end else begin
        for (int unsigned word = 0; word < words; word++) begin
          if (!in_use[merge_alloc_free.pool][int'(merge_alloc_free.addr)+word]
              || user_vrf[merge_alloc_free.pool][int'(merge_alloc_free.addr)+word] != merge_alloc_free.vrf) begin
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
      reclaim_early = longint'(cycle) - free_stamps[0] < longint'(RECLAIM_DELAY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      outstanding <= 0;
      open_req    <= '0;
      free_stamps.delete();
      for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
        for (int unsigned word = 0; word < MAX_WORDS; word++) begin
          in_use[pool][word]   <= 1'b0;
          user_vrf[pool][word] <= '0;
          freed_at[pool][word] <= NEVER;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (alloc_fire) begin
        open_req <= merge_alloc_req;
      end
      outstanding <= outstanding + int'(alloc_fire) - int'(alloc_merge_rsp_valid);
      if (alloc_merge_rsp_valid && !rsp_misplaced && open_req.pool <= POOL_LF3) begin
        for (int unsigned word = 0; word < block_words(open_req.pool, open_req.size_class); word++) begin
          in_use[open_req.pool][int'(alloc_merge_rsp_addr)+word]   <= 1'b1;
          user_vrf[open_req.pool][int'(alloc_merge_rsp_addr)+word] <= open_req.vrf;
        end
      end
      if (free_fire && !free_unowned && merge_alloc_free.pool <= POOL_LF3) begin
        for (
            int unsigned word = 0; word < block_words(merge_alloc_free.pool, merge_alloc_free.size_class); word++
        ) begin
          in_use[merge_alloc_free.pool][int'(merge_alloc_free.addr)+word]   <= 1'b0;
          freed_at[merge_alloc_free.pool][int'(merge_alloc_free.addr)+word] <= longint'(cycle);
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
  logic [NUM_POOLS-1:0] pages_balance;
  logic [NUM_POOLS-1:0] live_within_owned;
  logic [NUM_POOLS-1:0] charged_sum;

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      longint owned;
      longint charged;
      longint usable;
      owned   = 0;
      charged = 0;
      for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
        owned += longint'(alloc_regs_vrf_live[vrf][pool]);
        charged += longint'(alloc_regs_vrf_charged[vrf][pool]);
      end
      usable = longint'(POOL_WORDS[pool]) - ((pool == 0) ? longint'(1 << PAGE_CLASS[0]) : 0);
      pages_balance[pool] = (owned + longint'(alloc_regs_pool_free[pool])
                             + (alloc_merge_lent[pool] ? longint'(1 << PAGE_CLASS[pool]) : 0) == usable);
      live_within_owned[pool] = (longint'(alloc_regs_pool_live[pool])
                                 <= owned + (alloc_merge_lent[pool] ? longint'(1 << PAGE_CLASS[pool]) : 0));
      charged_sum[pool] = (charged == longint'(alloc_regs_pool_charged[pool]));
    end
  end

  // ===========================================================================
  // Holds and the maximum
  // ===========================================================================

  // The maximum in effect is the one the hold check read, a cycle after the
  // request was taken
  pool_pages_t             request_hold;
  logic        [VRF_W-1:0] request_vrf;
  pool_words_t             request_max;
  logic                    request_max_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_hold     <= '0;
      request_vrf      <= '0;
      request_max      <= '0;
      request_max_take <= 1'b0;
    end else begin
      request_max_take <= charge_accept;
      if (charge_accept) begin
        request_hold <= hold_pages(upd_alloc_charge_len);
        request_vrf  <= upd_alloc_charge_vrf;
      end
      if (request_max_take) begin
        request_max <= cfg_pool_max[request_vrf];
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
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      longint page_words;
      page_words = longint'(1) << PAGE_CLASS[pool];
      if (request_hold[pool] != '0 && int'(request_vrf) < NUM_VRF
          && longint'(alloc_regs_vrf_live[request_vrf][pool]) + longint'(alloc_regs_vrf_charged[request_vrf][pool])
             + longint'(request_hold[pool]) * page_words > longint'(request_max[pool])) begin
        grant_above_max = 1'b1;
      end
      if (merge_alloc_release_valid && int'(merge_alloc_release_vrf) < NUM_VRF
          && longint'(merge_alloc_release_pages[pool]) * page_words
             > longint'(alloc_regs_vrf_charged[merge_alloc_release_vrf][pool])) begin
        release_above_held = 1'b1;
      end
    end
  end

  // Owned pages move by one page a cycle and held pages by at most one hold
  // and one refilled page up or one release and one taken page down, so a
  // count that wraps below zero shows as a jump
  logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] live_last;
  logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] charged_last;
  logic                                           owned_wrapped;
  logic                                           held_wrapped;

  always_ff @(posedge clk) begin
    live_last    <= alloc_regs_vrf_live;
    charged_last <= alloc_regs_vrf_charged;
  end

  always_comb begin
    owned_wrapped = 1'b0;
    held_wrapped  = 1'b0;
    for (int unsigned vrf = 0; vrf < MAX_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
        longint page_words;
        longint owned_step;
        longint held_step;
        page_words = longint'(1) << PAGE_CLASS[pool];
        owned_step = longint'(alloc_regs_vrf_live[vrf][pool]) - longint'(live_last[vrf][pool]);
        held_step  = longint'(alloc_regs_vrf_charged[vrf][pool]) - longint'(charged_last[vrf][pool]);
        if (owned_step != 0 && owned_step != page_words && owned_step != -page_words) begin
          owned_wrapped = 1'b1;
        end
        if (held_step > (longint'(MAX_HOLD) + 1) * page_words
            || held_step < -(longint'(MAX_RELEASE) + 1) * page_words) begin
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
  assert property (merge_alloc_req_valid && !alloc_merge_req_ready |=> merge_alloc_req_valid && $stable(
      merge_alloc_req
  ));
  a_free_hold :
  assert property (merge_alloc_free_valid && !alloc_merge_free_ready |=> merge_alloc_free_valid && $stable(
      merge_alloc_free
  ));
  a_req_legal :
  assert property (alloc_fire |-> merge_alloc_req.pool <= POOL_LF3
                                && int'(merge_alloc_req.vrf) < NUM_VRF
                                && int'(merge_alloc_req.size_class) <= PAGE_CLASS[merge_alloc_req.pool]);
  a_free_legal :
  assert property (free_fire |-> merge_alloc_free.pool <= POOL_LF3
                                 && int'(merge_alloc_free.vrf) < NUM_VRF
                                 && int'(merge_alloc_free.size_class) <= PAGE_CLASS[merge_alloc_free.pool]);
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
  assert property (reclaim_pop |-> reclaim_age >= AGE_W'(RECLAIM_DELAY) && !reclaim_early);
  a_reclaim_full :
  assert property (reclaim_count == COUNT_W'(RECLAIM_DEPTH) |-> !alloc_merge_free_ready);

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
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        max_below_live |= cfg_pool_max[vrf][pool] < alloc_regs_vrf_live[vrf][pool];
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

endmodule
