// =============================================================================
// chn_alloc.sv : block allocator of the trie pools
// =============================================================================

module chn_alloc
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384,

    // Pool layout, LF1 first
    parameter int unsigned POOLS = NUM_POOLS,
    parameter logic [POOLS-1:0][31:0] POOL_WORDS = {LF3_WORDS, C3_WORDS, LF2_WORDS, C2_WORDS, LF1_WORDS},
    parameter logic [POOLS-1:0][CLASS_W-1:0] POOL_CLASS = POOL_TOP,
    parameter int unsigned POOL_SEL_W = POOL_ID_W,
    parameter int unsigned RECLAIM_CYCLES = RECLAIM_DELAY,

    // Quota in pages against fractions of every pool, else in words against
    // per-pool limits. The status counts are in the same unit.
    parameter bit PAGE_QUOTA = 1'b0,
    parameter int unsigned CHARGE_LEN_W = LEN_W,
    parameter int unsigned HOLD_PAGES_W = HOLD_W,
    parameter int unsigned PAGES_W = WORDS_W - 1,
    parameter int unsigned COUNT_W = PAGE_QUOTA ? PAGES_W : WORDS_W,
    parameter type limit_t = logic [NUM_POOLS-1:0][WORDS_W-1:0],
    parameter type request_t = alloc_req_t,
    parameter type free_t = free_req_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Configuration
    input limit_t [MAX_VRF-1:0] cfg_pool_min,
    input limit_t [MAX_VRF-1:0] cfg_pool_max,

    // Commit charges
    input  logic                                         upd_alloc_charge_valid,
    input  logic    [       VRF_W-1:0]                   upd_alloc_charge_vrf,
    input  logic    [CHARGE_LEN_W-1:0]                   upd_alloc_charge_len,
    output logic                                         alloc_upd_charge_done,
    output status_e                                      alloc_upd_charge_code,
    input  logic                                         merge_alloc_release_valid,
    input  logic    [       VRF_W-1:0]                   merge_alloc_release_vrf,
    input  logic    [       POOLS-1:0][HOLD_PAGES_W-1:0] merge_alloc_release_pages,

    // Merge engine blocks
    input  logic                       merge_alloc_req_valid,
    output logic                       alloc_merge_req_ready,
    input  request_t                   merge_alloc_req,
    output logic                       alloc_merge_rsp_valid,
    output logic     [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                       alloc_merge_rsp_page,
    output logic                       alloc_merge_rsp_lent,
    output logic     [      POOLS-1:0] alloc_merge_lent,
    output logic                       alloc_merge_quiet,
    input  logic     [      POOLS-1:0] merge_alloc_credit_valid,
    input  logic     [      VRF_W-1:0] merge_alloc_credit_vrf,
    output logic     [      POOLS-1:0] alloc_merge_credit,
    input  logic                       merge_alloc_free_valid,
    output logic                       alloc_merge_free_ready,
    input  free_t                      merge_alloc_free,

    // Status
    output logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] alloc_regs_vrf_live,
    output logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] alloc_regs_vrf_charged,
    output logic [  POOLS-1:0][COUNT_W-1:0]              alloc_regs_pool_free,
    output logic [  POOLS-1:0][WORDS_W-1:0]              alloc_regs_pool_live,
    output logic [  POOLS-1:0][COUNT_W-1:0]              alloc_regs_pool_charged
);

  // ===========================================================================
  // Pool geometry
  // ===========================================================================

  localparam int unsigned VRF_IDX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned RECLAIM_DEPTH = 8;

  // ===========================================================================
  // Allocation request
  // ===========================================================================

  logic                                        alloc_busy_q;
  logic                                        alloc_sent_q;
  request_t                                    alloc_req_q;
  logic                                        init_done_q;
  logic     [      POOLS-1:0]                  pool_init_done;
  logic     [      POOLS-1:0]                  pool_idle;
  logic     [      POOLS-1:0]                  pool_settled;
  logic     [      POOLS-1:0]                  pool_can_alloc;
  logic     [      POOLS-1:0]                  pool_alloc_start;
  logic     [      POOLS-1:0]                  pool_free_start;
  logic     [      POOLS-1:0]                  pool_rsp_valid;
  logic     [      POOLS-1:0][POOL_ADDR_W-1:0] pool_rsp_addr;
  logic     [      POOLS-1:0]                  pool_rsp_page;
  logic     [      POOLS-1:0]                  pool_rsp_lent;
  logic                                        rsp_valid_q;
  logic     [POOL_ADDR_W-1:0]                  rsp_addr_q;
  logic                                        rsp_page_q;
  logic                                        rsp_lent_q;
  logic                                        alloc_fire;

  assign alloc_merge_req_ready = init_done_q && !alloc_busy_q;
  assign alloc_fire            = merge_alloc_req_valid && alloc_merge_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      alloc_busy_q <= 1'b0;
      alloc_sent_q <= 1'b0;
      alloc_req_q  <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_addr_q   <= '0;
      rsp_page_q   <= 1'b0;
      rsp_lent_q   <= 1'b0;
    end else begin
      init_done_q <= &pool_init_done;
      rsp_valid_q <= |pool_rsp_valid;
      if (alloc_fire) begin
        alloc_busy_q <= 1'b1;
        alloc_req_q  <= merge_alloc_req;
      end
      if (|pool_alloc_start) begin
        alloc_sent_q <= 1'b1;
      end
      if (|pool_rsp_valid) begin
        alloc_busy_q <= 1'b0;
        alloc_sent_q <= 1'b0;
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          if (pool_rsp_valid[pool]) begin
            rsp_addr_q <= pool_rsp_addr[pool];
            rsp_page_q <= pool_rsp_page[pool];
            rsp_lent_q <= pool_rsp_lent[pool];
          end
        end
      end
    end
  end

  assign init_done             = init_done_q;
  assign alloc_merge_rsp_valid = rsp_valid_q;
  assign alloc_merge_rsp_addr  = rsp_addr_q;
  assign alloc_merge_rsp_page  = rsp_page_q;
  assign alloc_merge_rsp_lent  = rsp_lent_q;

  // ===========================================================================
  // Reclaim queue
  // ===========================================================================

  logic  reclaim_push_ready;
  logic  reclaim_valid;
  logic  reclaim_pop;
  logic  reclaim_drop;
  logic  reclaim_empty;
  free_t reclaim_head;

  chn_alloc_reclaim #(
      .DEPTH  (RECLAIM_DEPTH),
      .DELAY  (RECLAIM_CYCLES),
      .entry_t(free_t)
  ) u_reclaim (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_alloc_free_valid && init_done_q),
      .push_ready(reclaim_push_ready),
      .push_data (merge_alloc_free),
      .pop_valid (reclaim_valid),
      .pop_ready (reclaim_pop),
      .pop_data  (reclaim_head),
      .empty     (reclaim_empty)
  );

  assign alloc_merge_free_ready = reclaim_push_ready && init_done_q;

  // A free naming no pool is dropped so it cannot block the queue
  assign reclaim_drop = reclaim_valid && (reclaim_head.pool >= POOL_SEL_W'(POOLS));
  assign reclaim_pop = (|pool_free_start) || reclaim_drop;
  assign alloc_merge_quiet = reclaim_empty && (&pool_settled);

  // ===========================================================================
  // Pools
  // ===========================================================================

  logic [NUM_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] owned_pages;
  logic [NUM_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] owned_counts;
  logic [  POOLS-1:0][PAGES_W-1:0]              charge_free_pages;
  logic [  POOLS-1:0][COUNT_W-1:0]              free_counts;
  logic [  POOLS-1:0][WORDS_W-1:0]              live_words;
  logic [  POOLS-1:0][NUM_VRF-1:0]              hold_take;
  logic [  POOLS-1:0][NUM_VRF-1:0]              hold_give;
  logic                                         credit_in_range;

  assign credit_in_range = int'(merge_alloc_credit_vrf) < NUM_VRF;

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    localparam int unsigned WORDS = POOL_WORDS[pool];
    localparam int unsigned TOP_CLASS = int'(POOL_CLASS[pool]);
    localparam int unsigned BLOCK_ADDR_W = $clog2(WORDS);
    localparam int unsigned PAGE_COUNT_W = $clog2((WORDS >> TOP_CLASS) + 1);
    localparam int unsigned COUNT_SHIFT = PAGE_QUOTA ? 0 : TOP_CLASS;

    // LF1 word 0 is the shared EMPTY segment, so its whole page stays out
    localparam int unsigned RESERVED_PAGES = (pool == 0) ? 1 : 0;

    logic [     NUM_VRF-1:0][PAGE_COUNT_W-1:0] pool_owned;
    logic [PAGE_COUNT_W-1:0]                   pages_free;
    logic [BLOCK_ADDR_W-1:0]                   rsp_addr;

    assign pool_alloc_start[pool] = alloc_busy_q && !alloc_sent_q && (alloc_req_q.pool == POOL_SEL_W'(pool))
                                    && pool_idle[pool] && pool_can_alloc[pool];
    assign pool_free_start[pool]  = reclaim_valid && (reclaim_head.pool == POOL_SEL_W'(pool)) && pool_idle[pool]
                                    && !pool_alloc_start[pool];

    chn_alloc_pool #(
        .WORDS         (WORDS),
        .TOP_CLASS     (TOP_CLASS),
        .NUM_VRF       (NUM_VRF),
        .RESERVED_PAGES(RESERVED_PAGES)
    ) u_pool (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_done   (pool_init_done[pool]),
        .idle        (pool_idle[pool]),
        .can_alloc   (pool_can_alloc[pool]),
        .alloc_start (pool_alloc_start[pool]),
        .alloc_vrf   (alloc_req_q.vrf[VRF_IDX_W-1:0]),
        .alloc_class (alloc_req_q.size_class),
        .alloc_mode  (alloc_req_q.mode),
        .free_start  (pool_free_start[pool]),
        .free_vrf    (reclaim_head.vrf[VRF_IDX_W-1:0]),
        .free_class  (reclaim_head.size_class),
        .free_addr   (BLOCK_ADDR_W'(reclaim_head.addr)),
        .rsp_valid   (pool_rsp_valid[pool]),
        .rsp_addr    (rsp_addr),
        .rsp_page    (pool_rsp_page[pool]),
        .rsp_lent    (pool_rsp_lent[pool]),
        .lent        (alloc_merge_lent[pool]),
        .settled     (pool_settled[pool]),
        .hold_take   (hold_take[pool]),
        .hold_give   (hold_give[pool]),
        .credit_valid(merge_alloc_credit_valid[pool] && credit_in_range),
        .credit_vrf  (merge_alloc_credit_vrf[VRF_IDX_W-1:0]),
        .credit      (alloc_merge_credit[pool]),
        .owned_pages (pool_owned),
        .free_pages  (pages_free),
        .live_words  (live_words[pool])
    );

    assign pool_rsp_addr[pool] = POOL_ADDR_W'(rsp_addr);
    assign free_counts[pool]   = COUNT_W'(pages_free) << COUNT_SHIFT;

    // The page quota counts a lent reserve page as free, because it is home
    // before the next entry merges
    if (PAGE_QUOTA) begin : g_lent_free
      assign charge_free_pages[pool] = PAGES_W'(pages_free) + PAGES_W'(alloc_merge_lent[pool]);
    end else begin : g_free
      assign charge_free_pages[pool] = PAGES_W'(pages_free);
    end

    for (genvar vrf = 0; vrf < NUM_VRF; vrf++) begin : g_vrf
      assign owned_pages[vrf][pool]  = PAGES_W'(pool_owned[vrf]);
      assign owned_counts[vrf][pool] = COUNT_W'(pool_owned[vrf]) << COUNT_SHIFT;
    end
  end

  // ===========================================================================
  // Holds
  // ===========================================================================

  logic [NUM_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] held_counts;
  logic [  POOLS-1:0][COUNT_W-1:0]              pool_held_counts;

  chn_alloc_charge #(
      .NUM_VRF     (NUM_VRF),
      .PAGES_W     (PAGES_W),
      .POOLS       (POOLS),
      .CHARGE_LEN_W(CHARGE_LEN_W),
      .HOLD_PAGES_W(HOLD_PAGES_W),
      .POOL_CLASS  (POOL_CLASS),
      .POOL_WORDS  (POOL_WORDS),
      .PAGE_QUOTA  (PAGE_QUOTA),
      .COUNT_W     (COUNT_W),
      .limit_t     (limit_t)
  ) u_charge (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_pool_min   (cfg_pool_min),
      .cfg_pool_max   (cfg_pool_max),
      .charge_valid   (upd_alloc_charge_valid),
      .charge_vrf     (upd_alloc_charge_vrf),
      .charge_len     (upd_alloc_charge_len),
      .charge_done    (alloc_upd_charge_done),
      .charge_code    (alloc_upd_charge_code),
      .release_valid  (merge_alloc_release_valid),
      .release_vrf    (merge_alloc_release_vrf),
      .release_pages  (merge_alloc_release_pages),
      .owned_pages    (owned_pages),
      .free_pages     (charge_free_pages),
      .hold_take      (hold_take),
      .hold_give      (hold_give),
      .held_words     (held_counts),
      .pool_held_words(pool_held_counts)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    alloc_regs_vrf_live    = '0;
    alloc_regs_vrf_charged = '0;
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      alloc_regs_vrf_live[vrf]    = owned_counts[vrf];
      alloc_regs_vrf_charged[vrf] = held_counts[vrf];
    end
  end

  assign alloc_regs_pool_free    = free_counts;
  assign alloc_regs_pool_live    = live_words;
  assign alloc_regs_pool_charged = pool_held_counts;

endmodule
