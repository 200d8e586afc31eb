// =============================================================================
// chn_lpm6_alloc_charge.sv : IPv6 page holds and fraction quota
// =============================================================================

module chn_lpm6_alloc_charge
  import chn_pkg::VRF_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::status_e;
  import chn_pkg::STS_OK;
  import chn_pkg::STS_QUOTA;
  import chn_pkg::STS_FULL;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned POOL_SHIFT = 0,
    parameter int unsigned PAGES_W    = L6_PAGES_W
) (
    input logic clk,
    input logic rst_n,

    // Fractions of every pool in 1/256 steps
    input logic [MAX_VRF-1:0][L6_FRAC_W-1:0] cfg_vrf_min,
    input logic [MAX_VRF-1:0][L6_FRAC_W-1:0] cfg_vrf_max,

    // Hold request, held until done
    input  logic                   charge_valid,
    input  logic    [   VRF_W-1:0] charge_vrf,
    input  logic    [L6_LEN_W-1:0] charge_len,
    output logic                   charge_done,
    output status_e                charge_code,

    // Release at retirement
    input logic                       release_valid,
    input logic           [VRF_W-1:0] release_vrf,
    input l6_pool_pages_t             release_pages,

    // Pool state
    input logic [     NUM_VRF-1:0][L6_NUM_POOLS-1:0][PAGES_W-1:0] owned_pages,
    input logic [L6_NUM_POOLS-1:0][     PAGES_W-1:0]              free_pages,
    input logic [L6_NUM_POOLS-1:0]                                pool_lent,
    input logic [L6_NUM_POOLS-1:0][     NUM_VRF-1:0]              hold_take,
    input logic [L6_NUM_POOLS-1:0][     NUM_VRF-1:0]              hold_give,

    // Held pages
    output logic [NUM_VRF-1:0][L6_NUM_POOLS-1:0][PAGES_W-1:0] held_pages
);

  // ===========================================================================
  // Widths and pool sizes
  // ===========================================================================

  localparam int unsigned POOLS = L6_NUM_POOLS;
  localparam int unsigned GROUP = 4;
  localparam int unsigned NUM_GROUPS = (NUM_VRF + GROUP - 1) / GROUP;
  localparam int unsigned CLAIM_W = PAGES_W + 1;
  localparam int unsigned GROUP_W = CLAIM_W + $clog2(GROUP + 1);
  localparam int unsigned NUM_PAIRS = (NUM_GROUPS + 1) / 2;
  localparam int unsigned PAIR_W = GROUP_W + 1;
  localparam int unsigned TOTAL_W = PAIR_W + $clog2(NUM_PAIRS + 1);
  localparam int unsigned QUOTA_W = PAGES_W + 2;
  localparam int unsigned VRF_IDX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned FRACTION_ONE = 256;
  localparam int unsigned FRACTION_SHIFT = 8;
  localparam int unsigned SCALED_W = L6_FRAC_W + 16;

  typedef logic [POOLS-1:0][CLAIM_W-1:0] pool_claims_t;
  typedef logic [POOLS-1:0][QUOTA_W-1:0] pool_usage_t;

  // Every pool holds a power of two of pages, so a fraction of it is a shift
  function automatic int unsigned pool_page_shift(input int unsigned pool);
    return $clog2(l6_pool_words(pool, POOL_SHIFT) >> l6_pool_top(pool));
  endfunction

  function automatic logic [L6_FRAC_W-1:0] capped(input logic [L6_FRAC_W-1:0] fraction);
    return (fraction > L6_FRAC_W'(FRACTION_ONE)) ? L6_FRAC_W'(FRACTION_ONE) : fraction;
  endfunction

  function automatic logic [CLAIM_W-1:0] pages_floor(input logic [L6_FRAC_W-1:0] fraction, input int unsigned pool);
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(capped(fraction)) << pool_page_shift(pool);
    return CLAIM_W'(scaled >> FRACTION_SHIFT);
  endfunction

  // The minimum is taken over the pages a VRF can own, without the merge
  // reserve and the shared empty page of LF1, so minimums summing to 256 fit
  function automatic int unsigned pool_kept_pages(input int unsigned pool);
    return (pool == L6_POOL_LF1) ? 2 : 1;
  endfunction

  function automatic logic [CLAIM_W-1:0] pages_minimum(input logic [L6_FRAC_W-1:0] fraction, input int unsigned pool);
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
  // Stage 1: requested hold and the requester's maximum
  // ===========================================================================

  logic           [    VRF_W-1:0] vrf_s1;
  logic           [  NUM_VRF-1:0] vrf_hit_s1;
  l6_pool_pages_t                 hold_s1;
  logic           [L6_FRAC_W-1:0] max_fraction_s1;

  always_ff @(posedge clk) begin
    if (accept) begin
      vrf_s1          <= charge_vrf;
      hold_s1         <= l6_hold_pages(charge_len);
      max_fraction_s1 <= cfg_vrf_max[charge_vrf];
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
  pool_claims_t                                         max_pages;

  assign vrf_index_s1 = vrf_s1[VRF_IDX_W-1:0];

  // An absent VRF owns nothing and may grow nowhere
  if (NUM_VRF < MAX_VRF) begin : g_absent
    assign absent_s1 = (vrf_s1 >= VRF_W'(NUM_VRF));
  end else begin : g_all_present
    assign absent_s1 = 1'b0;
  end

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      max_pages[pool] = pages_floor(max_fraction_s1, pool);
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        min_pages[vrf][pool]  = pages_minimum(cfg_vrf_min[vrf], pool);
        held_after[vrf][pool] = CLAIM_W'(held_q[vrf][pool]) + (vrf_hit_s1[vrf] ? CLAIM_W'(hold_s1[pool]) : '0);
      end
    end
  end

  pool_claims_t   [  NUM_VRF-1:0]                           min_pages_s2;
  pool_claims_t   [  NUM_VRF-1:0]                           held_after_s2;
  pool_claims_t                                             requester_held_s2;
  pool_claims_t                                             max_pages_s2;
  logic                                                     absent_s2;
  logic           [VRF_IDX_W-1:0]                           vrf_index_s2;
  l6_pool_pages_t                                           hold_s2;
  logic           [  NUM_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] owned_s2;
  logic           [    POOLS-1:0][PAGES_W-1:0]              free_s2;

  // Owned, free and held pages are read in one cycle. A page taken under a
  // hold or refilled into one moves between owned and held at a single edge,
  // so only a snapshot of all three from one cycle is exact. A lent reserve
  // page counts as free here, because it is home before the next entry merges.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      owned_s2 <= owned_pages;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        free_s2[pool] <= free_pages[pool] + PAGES_W'(pool_lent[pool]);
      end
      min_pages_s2      <= min_pages;
      held_after_s2     <= held_after;
      requester_held_s2 <= held_after[vrf_index_s1];
      max_pages_s2      <= max_pages;
      absent_s2         <= absent_s1;
      vrf_index_s2      <= vrf_index_s1;
      hold_s2           <= hold_s1;
    end
  end

  // ===========================================================================
  // Stage 3: unmet minimums and pages of the requester
  // ===========================================================================

  pool_claims_t [NUM_VRF-1:0] unmet_pages;
  pool_usage_t                usage;
  pool_usage_t                usage_owned;

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        logic [CLAIM_W-1:0] owned;
        owned = CLAIM_W'(owned_s2[vrf][pool]);
        unmet_pages[vrf][pool] = (min_pages_s2[vrf][pool] > owned) ? min_pages_s2[vrf][pool] - owned : '0;
      end
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      usage[pool]       = QUOTA_W'(owned_s2[vrf_index_s2][pool]) + QUOTA_W'(requester_held_s2[pool]);
      usage_owned[pool] = QUOTA_W'(owned_s2[vrf_index_s2][pool]) + QUOTA_W'(hold_s2[pool]);
    end
  end

  pool_claims_t   [  NUM_VRF-1:0]              unmet_pages_s3;
  pool_claims_t   [  NUM_VRF-1:0]              held_after_s3;
  pool_usage_t                                 usage_s3;
  pool_usage_t                                 usage_owned_s3;
  logic           [    POOLS-1:0][PAGES_W-1:0] free_s3;
  pool_claims_t                                max_pages_s3;
  logic                                        absent_s3;
  logic           [VRF_IDX_W-1:0]              vrf_index_s3;
  l6_pool_pages_t                              hold_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      unmet_pages_s3 <= unmet_pages;
      held_after_s3  <= held_after_s2;
      usage_s3       <= usage;
      usage_owned_s3 <= usage_owned;
      free_s3        <= free_s2;
      max_pages_s3   <= max_pages_s2;
      absent_s3      <= absent_s2;
      vrf_index_s3   <= vrf_index_s2;
      hold_s3        <= hold_s2;
    end
  end

  // ===========================================================================
  // Stage 4: claim of every VRF on free pages, quota of the requester
  // ===========================================================================

  // A VRF claims the larger of its unmet minimum and its held pages, because
  // its own adds draw on its minimum first. Quota and full apply only in the
  // pools that the hold grows. Quota counts owned pages only, and an excess
  // that comes from the holds of pending entries is answered full instead,
  // because it goes away when they retire.
  pool_claims_t [NUM_VRF-1:0] claim;
  logic         [  POOLS-1:0] quota;
  logic         [  POOLS-1:0] over_held;

  always_comb begin
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        claim[vrf][pool] = (unmet_pages_s3[vrf][pool] > held_after_s3[vrf][pool]) ? unmet_pages_s3[vrf][pool]
                                                                                  : held_after_s3[vrf][pool];
      end
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      quota[pool]     = absent_s3 || ((hold_s3[pool] != '0) && (usage_owned_s3[pool] > QUOTA_W'(max_pages_s3[pool])));
      over_held[pool] = (hold_s3[pool] != '0) && (usage_s3[pool] > QUOTA_W'(max_pages_s3[pool]));
    end
  end

  pool_claims_t   [  NUM_VRF-1:0]              claim_s4;
  logic           [    POOLS-1:0]              quota_s4;
  logic                                        over_held_s4;
  logic           [    POOLS-1:0][PAGES_W-1:0] free_s4;
  logic           [VRF_IDX_W-1:0]              vrf_index_s4;
  l6_pool_pages_t                              hold_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      claim_s4     <= claim;
      quota_s4     <= quota;
      over_held_s4 <= |over_held;
      free_s4      <= free_s3;
      vrf_index_s4 <= vrf_index_s3;
      hold_s4      <= hold_s3;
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

  logic           [NUM_GROUPS-1:0][  POOLS-1:0][GROUP_W-1:0] group_sum_s5;
  logic           [     POOLS-1:0]                           quota_s5;
  logic                                                      over_held_s5;
  logic           [     POOLS-1:0][PAGES_W-1:0]              free_s5;
  logic           [ VRF_IDX_W-1:0]                           vrf_index_s5;
  l6_pool_pages_t                                            hold_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      group_sum_s5 <= group_sum;
      quota_s5     <= quota_s4;
      over_held_s5 <= over_held_s4;
      free_s5      <= free_s4;
      vrf_index_s5 <= vrf_index_s4;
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

  logic           [NUM_PAIRS-1:0][  POOLS-1:0][PAIR_W-1:0] pair_sum_s6;
  logic           [    POOLS-1:0]                          quota_s6;
  logic                                                    over_held_s6;
  logic           [    POOLS-1:0][PAGES_W-1:0]             free_s6;
  logic           [VRF_IDX_W-1:0]                          vrf_index_s6;
  l6_pool_pages_t                                          hold_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      pair_sum_s6  <= pair_sum;
      quota_s6     <= quota_s5;
      over_held_s6 <= over_held_s5;
      free_s6      <= free_s5;
      vrf_index_s6 <= vrf_index_s5;
      hold_s6      <= hold_s5;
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

  logic           [    POOLS-1:0][TOTAL_W-1:0] claimed_s7;
  logic           [    POOLS-1:0]              quota_s7;
  logic                                        over_held_s7;
  logic           [    POOLS-1:0][PAGES_W-1:0] free_s7;
  logic           [VRF_IDX_W-1:0]              vrf_index_s7;
  l6_pool_pages_t                              hold_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      claimed_s7   <= claimed;
      quota_s7     <= quota_s6;
      over_held_s7 <= over_held_s6;
      free_s7      <= free_s6;
      vrf_index_s7 <= vrf_index_s6;
      hold_s7      <= hold_s6;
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
    end else if (over_held_s7 || (|full)) begin
      code = STS_FULL;
    end else begin
      code = STS_OK;
    end
  end

  status_e                      code_q;
  logic                         granted_q;
  logic           [NUM_VRF-1:0] grant_hit_q;
  l6_pool_pages_t               grant_pages_q;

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
        grant_hit_q[vrf] <= (vrf_index_s7 == VRF_IDX_W'(vrf));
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
  // every VRF. A page taken under a hold leaves the hold in the cycle its
  // owner's count grows.
  localparam int unsigned DELTA_W = L6_HOLD_W + 2;

  typedef logic [POOLS-1:0][DELTA_W-1:0] pool_deltas_t;

  logic                         release_valid_q;
  logic           [NUM_VRF-1:0] release_hit_q;
  l6_pool_pages_t               release_pages_q;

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
      held_q <= '0;
    end else begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          held_q[vrf][pool] <= held_q[vrf][pool]
                               + {{(PAGES_W - DELTA_W) {delta[vrf][pool][DELTA_W-1]}}, delta[vrf][pool]}
                               - PAGES_W'(hold_take[pool][vrf]) + PAGES_W'(hold_give[pool][vrf]);
        end
      end
    end
  end

  assign held_pages = held_q;

endmodule
