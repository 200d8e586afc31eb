// =============================================================================
// chn_lpm6_alloc_formal_chk.sv : IPv6 page ownership and pool guarantee
// =============================================================================

module chn_lpm6_alloc_formal_chk
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_lpm6_formal_pkg::*;
#(
    parameter int unsigned                          NUM_VRF        = 16,
    parameter int unsigned                          POOLS          = L6_NUM_POOLS,
    parameter logic        [POOLS-1:0][       31:0] POOL_WORDS     = '0,
    parameter logic        [POOLS-1:0][CLASS_W-1:0] POOL_CLASS     = '0,
    parameter int unsigned                          PAGES_W        = L6_PAGES_W,
    parameter int unsigned                          RECLAIM_CYCLES = L6_RECLAIM_DELAY
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [MAX_VRF-1:0][L6_FRAC_W-1:0] cfg_pool_min,
    input logic [MAX_VRF-1:0][L6_FRAC_W-1:0] cfg_pool_max,

    input logic                            charge_valid,
    input logic                            release_valid,
    input logic [VRF_W-1:0]                release_vrf,
    input logic [POOLS-1:0][L6_HOLD_W-1:0] release_pages,

    input logic                            req_valid,
    input logic                            req_ready,
    input l6_alloc_req_t                   req,
    input logic                            alloc_busy,
    input logic                            rsp_valid,
    input logic          [POOL_ADDR_W-1:0] rsp_addr,
    input logic                            free_valid,
    input logic                            free_ready,
    input l6_pool_t                        free_pool,
    input logic          [    CLASS_W-1:0] free_class,
    input logic          [POOL_ADDR_W-1:0] free_addr,
    input logic          [      POOLS-1:0] lent,

    input logic [MAX_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] vrf_owned,
    input logic [MAX_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] vrf_held,
    input logic [  POOLS-1:0][PAGES_W-1:0]              pool_free
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SUM_W = PAGES_W + 6;

  function automatic int unsigned largest_pool();
    int unsigned words;
    words = 1;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (POOL_WORDS[pool] > words) begin
        words = POOL_WORDS[pool];
      end
    end
    return words;
  endfunction

  localparam int unsigned MAX_WORDS = largest_pool();

  // ===========================================================================
  // Blocks held by the merge engine
  // ===========================================================================

  // Every word of every pool: held or not, by which VRF, and the cycle of its
  // last free
  logic                   word_held    [POOLS][MAX_WORDS];
  logic     [  VRF_W-1:0] word_vrf     [POOLS][MAX_WORDS];
  longint                 word_freed_at[POOLS][MAX_WORDS];
  longint                 cycle;
  logic     [  VRF_W-1:0] open_vrf;
  l6_pool_t               open_pool;
  logic     [CLASS_W-1:0] open_class;

  logic                   rsp_overlap;
  logic                   rsp_early;
  logic                   rsp_foreign;
  logic                   free_unheld;

  // The block of an answer and of a free, and the page around the answer
  function automatic int unsigned block_words(input logic [CLASS_W-1:0] size_class);
    return 1 << size_class;
  endfunction

  always_comb begin
    int unsigned pool;
    int unsigned base;
    int unsigned page;
    rsp_overlap = 1'b0;
    rsp_early   = 1'b0;
    rsp_foreign = 1'b0;
    free_unheld = 1'b0;
    pool        = int'(open_pool);
    base        = 0;
    page        = 0;
    if (rsp_valid && pool < POOLS) begin
      base = int'(rsp_addr) & ~(block_words(open_class) - 1);
      page = int'(rsp_addr) & ~(block_words(POOL_CLASS[pool]) - 1);
      for (int unsigned word = 0; word < block_words(open_class); word++) begin
        if (base + word < MAX_WORDS) begin
          rsp_overlap = rsp_overlap || word_held[pool][base+word];
          rsp_early   = rsp_early || (cycle - word_freed_at[pool][base+word] < longint'(RECLAIM_CYCLES));
        end
      end
      for (int unsigned word = 0; word < block_words(POOL_CLASS[pool]); word++) begin
        if (page + word < MAX_WORDS) begin
          rsp_foreign = rsp_foreign || (word_held[pool][page+word] && word_vrf[pool][page+word] != open_vrf);
        end
      end
    end
    if (free_valid && int'(free_pool) < POOLS && int'(free_addr) < MAX_WORDS) begin
      free_unheld = !word_held[free_pool][int'(free_addr)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle    <= '0;
      open_vrf   <= '0;
      open_pool  <= '0;
      open_class <= '0;
      for (int pool = 0; pool < POOLS; pool++) begin
        for (int word = 0; word < MAX_WORDS; word++) begin
          word_held[pool][word]     <= 1'b0;
          word_vrf[pool][word]      <= '0;
          word_freed_at[pool][word] <= -longint'(RECLAIM_CYCLES);
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (req_valid && req_ready) begin
        open_vrf   <= req.vrf;
        open_pool  <= req.pool;
        open_class <= req.size_class;
      end
      if (rsp_valid && int'(open_pool) < POOLS) begin
        for (int unsigned word = 0; word < block_words(open_class); word++) begin
          if (int'(rsp_addr) + word < MAX_WORDS) begin
            word_held[open_pool][int'(rsp_addr)+word] <= 1'b1;
            word_vrf[open_pool][int'(rsp_addr)+word]  <= open_vrf;
          end
        end
      end
      if (free_valid && free_ready && int'(free_pool) < POOLS) begin
        for (int unsigned word = 0; word < block_words(free_class); word++) begin
          if (int'(free_addr) + word < MAX_WORDS) begin
            word_held[free_pool][int'(free_addr)+word]     <= 1'b0;
            word_freed_at[free_pool][int'(free_addr)+word] <= cycle;
          end
        end
      end
    end
  end

  // No block is handed out twice, or again before the reclaim delay, and a
  // page holds the blocks of one VRF
  a_block_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !rsp_overlap);

  a_block_reclaimed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !rsp_early);

  a_page_one_vrf :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !rsp_foreign);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !free_unheld);

  // ===========================================================================
  // Pool guarantee
  // ===========================================================================

  logic [POOLS-1:0] pool_short;
  logic [POOLS-1:0] pool_over_max;

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      logic        [SUM_W-1:0] claimed;
      int unsigned             pages;
      pages               = POOL_WORDS[pool] >> POOL_CLASS[pool];
      claimed             = '0;
      pool_over_max[pool] = 1'b0;
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        logic [SUM_W-1:0] minimum;
        logic [SUM_W-1:0] owned;
        logic [SUM_W-1:0] held;
        logic [SUM_W-1:0] unmet;
        minimum = SUM_W'(fraction_pages(cfg_pool_min[vrf], pages - kept_pages(pool)));
        owned   = SUM_W'(vrf_owned[vrf][pool]);
        held    = SUM_W'(vrf_held[vrf][pool]);
        unmet   = (minimum > owned) ? minimum - owned : '0;
        claimed = claimed + ((unmet > held) ? unmet : held);
        if (owned + held > SUM_W'(fraction_pages(cfg_pool_max[vrf], pages))) begin
          pool_over_max[pool] = 1'b1;
        end
      end
      pool_short[pool] = SUM_W'(pool_free[pool]) + SUM_W'(lent[pool]) < claimed + 1'b1;
    end
  end

  // A raised minimum can ask for pages that others already own or hold, and a
  // lowered maximum removes nothing. Each rule is then not checked until it
  // holds again.
  logic [MAX_VRF-1:0][L6_FRAC_W-1:0] min_q;
  logic [MAX_VRF-1:0][L6_FRAC_W-1:0] max_q;
  logic                              min_raised;
  logic                              max_lowered;
  logic                              short_excused_q;
  logic                              over_excused_q;

  always_comb begin
    min_raised  = 1'b0;
    max_lowered = 1'b0;
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      min_raised  = min_raised || (cfg_pool_min[vrf] > min_q[vrf]);
      max_lowered = max_lowered || (cfg_pool_max[vrf] < max_q[vrf]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_q           <= '0;
      max_q           <= '1;
      short_excused_q <= 1'b0;
      over_excused_q  <= 1'b0;
    end else begin
      min_q <= cfg_pool_min;
      max_q <= cfg_pool_max;
      if (min_raised) begin
        short_excused_q <= 1'b1;
      end else if (pool_short == '0) begin
        short_excused_q <= 1'b0;
      end
      if (max_lowered) begin
        over_excused_q <= 1'b1;
      end else if (pool_over_max == '0) begin
        over_excused_q <= 1'b0;
      end
    end
  end

  a_pool_reserve_and_claims :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_done && !short_excused_q && !min_raised |-> pool_short == '0);

  a_pool_within_max :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_done && !over_excused_q && !max_lowered |-> pool_over_max == '0);

  // ===========================================================================
  // What the proof assumes of the update processor and merge engine
  // ===========================================================================

  logic [CHARGE_GAP-1:0] charge_recent;
  logic [           1:0] release_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_recent  <= '0;
      release_recent <= '0;
    end else begin
      charge_recent  <= {charge_recent[CHARGE_GAP-2:0], charge_valid};
      release_recent <= {release_recent[0], release_valid};
    end
  end

  a_charge_gap :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> charge_recent == '0);

  a_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> !alloc_busy && !req_valid && release_recent == '0);

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_release
    a_release_within_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     release_valid |-> SUM_W'(release_pages[pool]) <= SUM_W'(vrf_held[release_vrf][pool]));
  end

  a_hold_left :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req.mode == ALLOC_HOLD |-> vrf_held[req.vrf][req.pool] != '0 && release_recent == '0);

  a_one_lend :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req.mode == ALLOC_RESERVE |-> lent == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
