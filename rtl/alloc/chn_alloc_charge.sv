// =============================================================================
// chn_alloc_charge.sv : page holds, quota and pool guarantees
// =============================================================================

module chn_alloc_charge
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16,
    parameter int unsigned PAGES_W = WORDS_W - 1,
    parameter int unsigned POOLS = NUM_POOLS,
    parameter int unsigned CHARGE_LEN_W = LEN_W,
    parameter int unsigned HOLD_PAGES_W = HOLD_W,
    parameter logic [POOLS-1:0][CLASS_W-1:0] POOL_CLASS = POOL_TOP,
    parameter logic [POOLS-1:0][31:0] POOL_WORDS = '0,
    parameter bit PAGE_QUOTA = 1'b0,
    parameter int unsigned COUNT_W = PAGE_QUOTA ? PAGES_W : WORDS_W,
    parameter type limit_t = logic [NUM_POOLS-1:0][WORDS_W-1:0]
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input limit_t [MAX_VRF-1:0] cfg_pool_min,
    input limit_t [MAX_VRF-1:0] cfg_pool_max,

    // Hold request, held until done
    input  logic                       charge_valid,
    input  logic    [       VRF_W-1:0] charge_vrf,
    input  logic    [CHARGE_LEN_W-1:0] charge_len,
    output logic                       charge_done,
    output status_e                    charge_code,

    // Release at retirement
    input logic                               release_valid,
    input logic [VRF_W-1:0]                   release_vrf,
    input logic [POOLS-1:0][HOLD_PAGES_W-1:0] release_pages,

    // Pool state
    input logic [NUM_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] owned_pages,
    input logic [  POOLS-1:0][PAGES_W-1:0]              free_pages,
    input logic [  POOLS-1:0][NUM_VRF-1:0]              hold_take,
    input logic [  POOLS-1:0][NUM_VRF-1:0]              hold_give,

    // Held pages, in words or with the page quota in pages
    output logic [NUM_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] held_words,
    output logic [  POOLS-1:0][COUNT_W-1:0]              pool_held_words
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned GROUP = 4;
  localparam int unsigned NUM_GROUPS = (NUM_VRF + GROUP - 1) / GROUP;
  localparam int unsigned CLAIM_W = PAGES_W + 1;
  localparam int unsigned GROUP_W = CLAIM_W + $clog2(GROUP + 1);
  localparam int unsigned NUM_PAIRS = (NUM_GROUPS + 1) / 2;
  localparam int unsigned PAIR_W = GROUP_W + 1;
  localparam int unsigned TOTAL_W = PAIR_W + $clog2(NUM_PAIRS + 1);
  localparam int unsigned QUOTA_W = PAGES_W + 2;
  localparam int unsigned VRF_IDX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned MAX_W = PAGE_QUOTA ? CLAIM_W : WORDS_W;

  typedef logic [POOLS-1:0][CLAIM_W-1:0] pool_claims_t;
  typedef logic [POOLS-1:0][QUOTA_W-1:0] pool_usage_t;
  typedef logic [POOLS-1:0][HOLD_PAGES_W-1:0] pool_hold_t;
  typedef logic [POOLS-1:0][MAX_W-1:0] pool_max_t;

  // ===========================================================================
  // Hold of an add
  // ===========================================================================

  // Pools are LF1 first, then the chunk and leaf pools of stages 2, 3 and on.
  // An add below /6 spans 2^(6-len) LF1 pages, any longer one a single page,
  // and an add longer than 8k bits one page in each pool of stage k.
  localparam int unsigned WHOLE_PAGE_LEN = 6;
  localparam int unsigned STRIDE = 8;

  function automatic pool_hold_t hold_pages_of(input logic [CHARGE_LEN_W-1:0] len);
    pool_hold_t pages;
    pages = '0;
    if (len != '0 && len < CHARGE_LEN_W'(WHOLE_PAGE_LEN)) begin
      pages[0] = HOLD_PAGES_W'(1) << (CHARGE_LEN_W'(WHOLE_PAGE_LEN) - len);
    end else if (len != '0) begin
      pages[0] = HOLD_PAGES_W'(1);
    end
    for (int unsigned stage = 2; 2 * stage - 2 < POOLS; stage++) begin
      if (int'(len) > STRIDE * stage) begin
        pages[2*stage-3] = HOLD_PAGES_W'(1);
        pages[2*stage-2] = HOLD_PAGES_W'(1);
      end
    end
    return pages;
  endfunction

  // ===========================================================================
  // Page quota limits
  // ===========================================================================

  // With the page quota a limit is a fraction of every pool in 1/256 steps,
  // and every pool holds a power of two of pages, so a fraction is a shift
  localparam int unsigned FRACTION_W = $bits(limit_t);
  localparam int unsigned FRACTION_ONE = 256;
  localparam int unsigned FRACTION_SHIFT = 8;
  localparam int unsigned SCALED_W = FRACTION_W + 16;

  function automatic int unsigned pool_page_shift(input int unsigned pool);
    return $clog2(POOL_WORDS[pool] >> POOL_CLASS[pool]);
  endfunction

  function automatic logic [FRACTION_W-1:0] capped(input logic [FRACTION_W-1:0] fraction);
    return (fraction > FRACTION_W'(FRACTION_ONE)) ? FRACTION_W'(FRACTION_ONE) : fraction;
  endfunction

  function automatic logic [CLAIM_W-1:0] pages_floor(input logic [FRACTION_W-1:0] fraction, input int unsigned pool);
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(capped(fraction)) << pool_page_shift(pool);
    return CLAIM_W'(scaled >> FRACTION_SHIFT);
  endfunction

  // The minimum is taken over the pages a VRF can own, without the merge
  // reserve and the shared empty page of LF1, so minimums summing to 256 fit
  function automatic int unsigned pool_kept_pages(input int unsigned pool);
    return (pool == 0) ? 2 : 1;
  endfunction

  function automatic logic [CLAIM_W-1:0] pages_minimum(input logic [FRACTION_W-1:0] fraction, input int unsigned pool);
    logic [SCALED_W-1:0] scaled;
    scaled = (SCALED_W'(capped(fraction)) << pool_page_shift(pool)) -
        SCALED_W'(capped(fraction)) * SCALED_W'(pool_kept_pages(pool));
    return CLAIM_W'(scaled >> FRACTION_SHIFT);
  endfunction

  // ===========================================================================
  // Stage valids
  // ===========================================================================

  localparam int unsigned STAGES = 7;

  logic [STAGES:1] valid_q;
  logic            done_q;
  logic            accept;

  assign accept = charge_valid && !(|valid_q) && !done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], accept};
      done_q  <= valid_q[STAGES];
    end
  end

  // ===========================================================================
  // Stage 1: requested hold
  // ===========================================================================

  logic       [  VRF_W-1:0] vrf_s1;
  logic       [NUM_VRF-1:0] vrf_hit_s1;
  pool_hold_t               hold_s1;

  always_ff @(posedge clk) begin
    if (accept) begin
      vrf_s1  <= charge_vrf;
      hold_s1 <= hold_pages_of(charge_len);
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        vrf_hit_s1[vrf] <= (charge_vrf == VRF_W'(vrf));
      end
    end
  end

  // ===========================================================================
  // Stage 2: limits in pages, holds with the new one
  // ===========================================================================

  logic         [  NUM_VRF-1:0][POOLS-1:0][PAGES_W-1:0] held_q;
  logic         [VRF_IDX_W-1:0]                         vrf_index_s1;
  logic                                                 absent_s1;
  pool_claims_t [  NUM_VRF-1:0]                         min_pages;
  pool_claims_t [  NUM_VRF-1:0]                         held_after;
  pool_max_t                                            requester_max;

  assign vrf_index_s1 = vrf_s1[VRF_IDX_W-1:0];

  // An absent VRF owns nothing and may grow nowhere
  if (NUM_VRF < MAX_VRF) begin : g_absent
    assign absent_s1 = (vrf_s1 >= VRF_W'(NUM_VRF));
  end else begin : g_all_present
    assign absent_s1 = 1'b0;
  end

  // Minimums and the requester's maximum. The page quota takes the maximum
  // when the request is accepted, the word quota a cycle later.
  if (PAGE_QUOTA) begin : g_page_limits
    limit_t max_fraction_s1;

    always_ff @(posedge clk) begin
      if (accept) begin
        max_fraction_s1 <= cfg_pool_max[charge_vrf];
      end
    end

    always_comb begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        requester_max[pool] = pages_floor(max_fraction_s1, pool);
        for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
          min_pages[vrf][pool] = pages_minimum(cfg_pool_min[vrf], pool);
        end
      end
    end
  end else begin : g_word_limits
    always_comb begin
      requester_max = cfg_pool_max[vrf_s1];
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          logic [WORDS_W:0] page_mask;
          page_mask = ((WORDS_W + 1)'(1) << POOL_CLASS[pool]) - 1'b1;
          min_pages[vrf][pool] = CLAIM_W'(((WORDS_W + 1)'(cfg_pool_min[vrf][pool]) + page_mask) >> POOL_CLASS[pool]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        held_after[vrf][pool] = CLAIM_W'(held_q[vrf][pool]) + (vrf_hit_s1[vrf] ? CLAIM_W'(hold_s1[pool]) : '0);
      end
    end
  end

  pool_claims_t [  NUM_VRF-1:0]                           min_pages_s2;
  pool_claims_t [  NUM_VRF-1:0]                           held_after_s2;
  pool_claims_t                                           requester_held_s2;
  pool_max_t                                              max_s2;
  logic                                                   absent_s2;
  logic         [    VRF_W-1:0]                           vrf_s2;
  logic         [VRF_IDX_W-1:0]                           vrf_index_s2;
  pool_hold_t                                             hold_s2;
  logic         [  NUM_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] owned_s2;
  logic         [    POOLS-1:0][PAGES_W-1:0]              free_s2;

  // Owned, free and held pages are read in one cycle. A page taken under a
  // hold or refilled into one moves between owned and held at a single edge,
  // so only a snapshot of all three from one cycle is exact.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      owned_s2          <= owned_pages;
      free_s2           <= free_pages;
      min_pages_s2      <= min_pages;
      held_after_s2     <= held_after;
      requester_held_s2 <= held_after[vrf_index_s1];
      max_s2            <= requester_max;
      absent_s2         <= absent_s1;
      vrf_s2            <= vrf_s1;
      vrf_index_s2      <= vrf_index_s1;
      hold_s2           <= hold_s1;
    end
  end

  // ===========================================================================
  // Stage 3: unmet minimums, pages of the requester, free pages
  // ===========================================================================

  pool_claims_t [NUM_VRF-1:0] unmet_pages;
  pool_usage_t                usage;

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        logic [CLAIM_W-1:0] owned;
        owned = CLAIM_W'(owned_s2[vrf][pool]);
        unmet_pages[vrf][pool] = (min_pages_s2[vrf][pool] > owned) ? min_pages_s2[vrf][pool] - owned : '0;
      end
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      usage[pool] = QUOTA_W'(owned_s2[vrf_index_s2][pool]) + QUOTA_W'(requester_held_s2[pool]);
    end
  end

  pool_claims_t [NUM_VRF-1:0]              unmet_pages_s3;
  pool_claims_t [NUM_VRF-1:0]              held_after_s3;
  pool_usage_t                             usage_s3;
  logic         [  POOLS-1:0][PAGES_W-1:0] free_s3;
  pool_max_t                               max_s3;
  logic                                    absent_s3;
  logic         [  VRF_W-1:0]              vrf_s3;
  pool_hold_t                              hold_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      unmet_pages_s3 <= unmet_pages;
      held_after_s3  <= held_after_s2;
      usage_s3       <= usage;
      free_s3        <= free_s2;
      max_s3         <= max_s2;
      absent_s3      <= absent_s2;
      vrf_s3         <= vrf_s2;
      hold_s3        <= hold_s2;
    end
  end

  // ===========================================================================
  // Stage 4: claim of every VRF on free pages, quota of the requester
  // ===========================================================================

  // A VRF claims the larger of its unmet minimum and its held pages, because
  // its own adds draw on its minimum first. Quota and full apply only in the
  // pools that the hold grows.
  pool_claims_t [NUM_VRF-1:0] claim;
  logic         [  POOLS-1:0] quota;
  logic                       held_excess_s7;

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        claim[vrf][pool] = (unmet_pages_s3[vrf][pool] > held_after_s3[vrf][pool]) ? unmet_pages_s3[vrf][pool]
                                                                                  : held_after_s3[vrf][pool];
      end
    end
  end

  // The page quota counts owned pages only, and an excess that comes from the
  // holds of pending entries is answered full instead, because it goes away
  // when they retire
  if (PAGE_QUOTA) begin : g_page_quota
    pool_usage_t             usage_owned_s3;
    logic        [POOLS-1:0] over_held;
    logic        [ STAGES:4] over_held_q;

    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          usage_owned_s3[pool] <= QUOTA_W'(owned_s2[vrf_index_s2][pool]) + QUOTA_W'(hold_s2[pool]);
        end
      end
    end

    always_comb begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        quota[pool]     = absent_s3 || ((hold_s3[pool] != '0) && (usage_owned_s3[pool] > QUOTA_W'(max_s3[pool])));
        over_held[pool] = (hold_s3[pool] != '0) && (usage_s3[pool] > QUOTA_W'(max_s3[pool]));
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        over_held_q[4] <= |over_held;
      end
      for (int unsigned stage = 5; stage <= STAGES; stage++) begin
        if (valid_q[stage-1]) begin
          over_held_q[stage] <= over_held_q[stage-1];
        end
      end
    end

    assign held_excess_s7 = over_held_q[STAGES];
  end else begin : g_word_quota
    always_comb begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        logic [QUOTA_W+WORDS_W-1:0] usage_words;
        usage_words = (QUOTA_W + WORDS_W)'(usage_s3[pool]) << POOL_CLASS[pool];
        quota[pool] = absent_s3 || ((hold_s3[pool] != '0) && (usage_words > (QUOTA_W + WORDS_W)'(max_s3[pool])));
      end
    end

    assign held_excess_s7 = 1'b0;
  end

  pool_claims_t [NUM_VRF-1:0]              claim_s4;
  logic         [  POOLS-1:0]              quota_s4;
  logic         [  POOLS-1:0][PAGES_W-1:0] free_s4;
  logic         [  VRF_W-1:0]              vrf_s4;
  pool_hold_t                              hold_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      claim_s4 <= claim;
      quota_s4 <= quota;
      free_s4  <= free_s3;
      vrf_s4   <= vrf_s3;
      hold_s4  <= hold_s3;
    end
  end

  // ===========================================================================
  // Stage 5: claims summed in groups of four VRFs
  // ===========================================================================

  logic [NUM_GROUPS-1:0][POOLS-1:0][GROUP_W-1:0] group_sum;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        group_sum[group][pool] = '0;
        for (int unsigned member = 0; member < GROUP; member++) begin
          if (group * GROUP + member < NUM_VRF) begin
            group_sum[group][pool] = group_sum[group][pool] + GROUP_W'(claim_s4[group*GROUP+member][pool]);
          end
        end
      end
    end
  end

  logic       [NUM_GROUPS-1:0][  POOLS-1:0][GROUP_W-1:0] group_sum_s5;
  logic       [     POOLS-1:0]                           quota_s5;
  logic       [     POOLS-1:0][PAGES_W-1:0]              free_s5;
  logic       [     VRF_W-1:0]                           vrf_s5;
  pool_hold_t                                            hold_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      group_sum_s5 <= group_sum;
      quota_s5     <= quota_s4;
      free_s5      <= free_s4;
      vrf_s5       <= vrf_s4;
      hold_s5      <= hold_s4;
    end
  end

  // ===========================================================================
  // Stages 6 and 7: claims of all VRFs, summed in pairs of groups
  // ===========================================================================

  logic [NUM_PAIRS-1:0][POOLS-1:0][PAIR_W-1:0] pair_sum;

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        pair_sum[pair][pool] = PAIR_W'(group_sum_s5[2*pair][pool]);
        if (2 * pair + 1 < NUM_GROUPS) begin
          pair_sum[pair][pool] = pair_sum[pair][pool] + PAIR_W'(group_sum_s5[2*pair+1][pool]);
        end
      end
    end
  end

  logic       [NUM_PAIRS-1:0][  POOLS-1:0][PAIR_W-1:0] pair_sum_s6;
  logic       [    POOLS-1:0]                          quota_s6;
  logic       [    POOLS-1:0][PAGES_W-1:0]             free_s6;
  logic       [    VRF_W-1:0]                          vrf_s6;
  pool_hold_t                                          hold_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      pair_sum_s6 <= pair_sum;
      quota_s6    <= quota_s5;
      free_s6     <= free_s5;
      vrf_s6      <= vrf_s5;
      hold_s6     <= hold_s5;
    end
  end

  logic [POOLS-1:0][TOTAL_W-1:0] claimed;

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      claimed[pool] = '0;
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        claimed[pool] = claimed[pool] + TOTAL_W'(pair_sum_s6[pair][pool]);
      end
    end
  end

  logic       [POOLS-1:0][TOTAL_W-1:0] claimed_s7;
  logic       [POOLS-1:0]              quota_s7;
  logic       [POOLS-1:0][PAGES_W-1:0] free_s7;
  logic       [VRF_W-1:0]              vrf_s7;
  pool_hold_t                          hold_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      claimed_s7 <= claimed;
      quota_s7   <= quota_s6;
      free_s7    <= free_s6;
      vrf_s7     <= vrf_s6;
      hold_s7    <= hold_s6;
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  // The merge reserve is the one page that the claims must leave free
  logic    [POOLS-1:0] full;
  status_e             code;

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      full[pool] = (hold_s7[pool] != '0) && (claimed_s7[pool] >= TOTAL_W'(free_s7[pool]));
    end
    if (|quota_s7) begin
      code = STS_QUOTA;
    end else if (held_excess_s7 || (|full)) begin
      code = STS_FULL;
    end else begin
      code = STS_OK;
    end
  end

  status_e                  code_q;
  logic                     granted_q;
  logic       [NUM_VRF-1:0] grant_hit_q;
  pool_hold_t               grant_pages_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q    <= STS_OK;
      granted_q <= 1'b0;
    end else begin
      granted_q <= valid_q[STAGES] && (code == STS_OK);
      if (valid_q[STAGES]) begin
        code_q <= code;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        grant_hit_q[vrf] <= (vrf_s7 == VRF_W'(vrf));
      end
      grant_pages_q <= hold_s7;
    end
  end

  assign charge_done = done_q;
  assign charge_code = code_q;

  // ===========================================================================
  // Held pages
  // ===========================================================================

  // A grant or a release reaches the counts two cycles after it is known, in
  // time for the next request, which reads them no earlier. The operands are
  // registered once more before the per-VRF adders, because each fans out to
  // every VRF, and the counts add a zero when nothing happened. A page taken
  // under a hold leaves the hold in the cycle its owner's count grows.
  localparam int unsigned DELTA_W = HOLD_PAGES_W + 2;

  typedef logic [POOLS-1:0][DELTA_W-1:0] pool_deltas_t;

  logic                                  release_valid_q;
  logic       [NUM_VRF-1:0]              release_hit_q;
  pool_hold_t                            release_pages_q;
  logic       [  POOLS-1:0][PAGES_W-1:0] pool_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_hit_q   <= '0;
      release_pages_q <= '0;
    end else begin
      release_valid_q <= release_valid;
      if (release_valid) begin
        for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
          release_hit_q[vrf] <= (release_vrf == VRF_W'(vrf));
        end
        release_pages_q <= release_pages;
      end
    end
  end

  // Update operands
  logic         [NUM_VRF-1:0] update_grant_q;
  logic         [NUM_VRF-1:0] update_release_q;
  pool_deltas_t               update_charge_q;
  pool_deltas_t               update_minus_release_q;
  pool_deltas_t               update_difference_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_grant_q         <= '0;
      update_release_q       <= '0;
      update_charge_q        <= '0;
      update_minus_release_q <= '0;
      update_difference_q    <= '0;
    end else begin
      update_grant_q   <= granted_q ? grant_hit_q : '0;
      update_release_q <= release_valid_q ? release_hit_q : '0;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        update_charge_q[pool] <= DELTA_W'(grant_pages_q[pool]);
        update_minus_release_q[pool] <= -DELTA_W'(release_pages_q[pool]);
        update_difference_q[pool]    <= (granted_q ? DELTA_W'(grant_pages_q[pool]) : '0)
                                        - (release_valid_q ? DELTA_W'(release_pages_q[pool]) : '0);
      end
    end
  end

  // Counts
  logic [NUM_VRF-1:0][POOLS-1:0][DELTA_W-1:0] delta;

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (update_grant_q[vrf] && update_release_q[vrf]) begin
          delta[vrf][pool] = update_difference_q[pool];
        end else if (update_grant_q[vrf]) begin
          delta[vrf][pool] = update_charge_q[pool];
        end else if (update_release_q[vrf]) begin
          delta[vrf][pool] = update_minus_release_q[pool];
        end else begin
          delta[vrf][pool] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      pool_held_q <= '0;
    end else begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          held_q[vrf][pool] <= held_q[vrf][pool]
                               + {{(PAGES_W - DELTA_W) {delta[vrf][pool][DELTA_W-1]}}, delta[vrf][pool]}
                               - PAGES_W'(hold_take[pool][vrf]) + PAGES_W'(hold_give[pool][vrf]);
        end
      end
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        pool_held_q[pool] <= pool_held_q[pool]
                             + {{(PAGES_W - DELTA_W) {update_difference_q[pool][DELTA_W-1]}}, update_difference_q[pool]}
                             - PAGES_W'(|hold_take[pool]) + PAGES_W'(|hold_give[pool]);
      end
    end
  end

  // Word counts scale by the page size, page counts stay as they are
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        held_words[vrf][pool] = COUNT_W'(held_q[vrf][pool]) << (PAGE_QUOTA ? 0 : POOL_CLASS[pool]);
      end
      pool_held_words[pool] = COUNT_W'(pool_held_q[pool]) << (PAGE_QUOTA ? 0 : POOL_CLASS[pool]);
    end
  end

endmodule
