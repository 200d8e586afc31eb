// =============================================================================
// chn_alloc.sv : block allocator of the five trie pools
// =============================================================================

module chn_alloc
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Configuration
    input logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] cfg_pool_min,
    input logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] cfg_pool_max,

    // Commit charges
    input  logic                    upd_alloc_charge_valid,
    input  logic        [VRF_W-1:0] upd_alloc_charge_vrf,
    input  logic        [LEN_W-1:0] upd_alloc_charge_len,
    output logic                    alloc_upd_charge_done,
    output status_e                 alloc_upd_charge_code,
    input  logic                    merge_alloc_release_valid,
    input  logic        [VRF_W-1:0] merge_alloc_release_vrf,
    input  pool_pages_t             merge_alloc_release_pages,

    // Merge engine blocks
    input  logic                         merge_alloc_req_valid,
    output logic                         alloc_merge_req_ready,
    input  alloc_req_t                   merge_alloc_req,
    output logic                         alloc_merge_rsp_valid,
    output logic       [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                         alloc_merge_rsp_page,
    output logic                         alloc_merge_rsp_lent,
    output logic       [  NUM_POOLS-1:0] alloc_merge_lent,
    output logic                         alloc_merge_quiet,
    input  logic       [  NUM_POOLS-1:0] merge_alloc_credit_valid,
    input  logic       [      VRF_W-1:0] merge_alloc_credit_vrf,
    output logic       [  NUM_POOLS-1:0] alloc_merge_credit,
    input  logic                         merge_alloc_free_valid,
    output logic                         alloc_merge_free_ready,
    input  free_req_t                    merge_alloc_free,

    // Status
    output logic        [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_live,
    output logic        [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_charged,
    output pool_words_t                                           alloc_regs_pool_free,
    output pool_words_t                                           alloc_regs_pool_live,
    output pool_words_t                                           alloc_regs_pool_charged
);

  // ===========================================================================
  // Pool geometry
  // ===========================================================================

  localparam int unsigned VRF_IDX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned RECLAIM_DEPTH = 8;
  localparam int unsigned PAGES_W = WORDS_W - 1;

  localparam int unsigned POOL_WORDS[NUM_POOLS] = '{LF1_WORDS, C2_WORDS, LF2_WORDS, C3_WORDS, LF3_WORDS};

  // LF1 word 0 is the shared EMPTY segment, so its whole page stays out
  localparam int unsigned POOL_RESERVED[NUM_POOLS] = '{1, 0, 0, 0, 0};

  // ===========================================================================
  // Allocation request
  // ===========================================================================

  logic                                          alloc_busy_q;
  logic                                          alloc_sent_q;
  alloc_req_t                                    alloc_req_q;
  logic                                          init_done_q;
  logic       [  NUM_POOLS-1:0]                  pool_init_done;
  logic       [  NUM_POOLS-1:0]                  pool_idle;
  logic       [  NUM_POOLS-1:0]                  pool_settled;
  logic       [  NUM_POOLS-1:0]                  pool_can_alloc;
  logic       [  NUM_POOLS-1:0]                  pool_alloc_start;
  logic       [  NUM_POOLS-1:0]                  pool_free_start;
  logic       [  NUM_POOLS-1:0]                  pool_rsp_valid;
  logic       [  NUM_POOLS-1:0][POOL_ADDR_W-1:0] pool_rsp_addr;
  logic       [  NUM_POOLS-1:0]                  pool_rsp_page;
  logic       [  NUM_POOLS-1:0]                  pool_rsp_lent;
  logic                                          rsp_valid_q;
  logic       [POOL_ADDR_W-1:0]                  rsp_addr_q;
  logic                                          rsp_page_q;
  logic                                          rsp_lent_q;
  logic                                          alloc_fire;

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
        for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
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

  logic      reclaim_push_ready;
  logic      reclaim_valid;
  logic      reclaim_pop;
  logic      reclaim_drop;
  logic      reclaim_empty;
  free_req_t reclaim_head;

  chn_alloc_reclaim #(
      .DEPTH(RECLAIM_DEPTH),
      .DELAY(RECLAIM_DELAY)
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
  assign reclaim_drop = reclaim_valid && (reclaim_head.pool > POOL_LF3);
  assign reclaim_pop = (|pool_free_start) || reclaim_drop;
  assign alloc_merge_quiet = reclaim_empty && (&pool_settled);

  // ===========================================================================
  // Pools
  // ===========================================================================

  logic [  NUM_VRF-1:0][NUM_POOLS-1:0][PAGES_W-1:0] owned_pages;
  logic [  NUM_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] owned_words;
  logic [NUM_POOLS-1:0][  PAGES_W-1:0]              free_pages;
  logic [NUM_POOLS-1:0][  NUM_VRF-1:0]              hold_take;
  logic [NUM_POOLS-1:0][  NUM_VRF-1:0]              hold_give;
  logic                                             credit_in_range;

  assign credit_in_range = int'(merge_alloc_credit_vrf) < NUM_VRF;
  pool_words_t free_words;
  pool_words_t live_words;

  for (genvar pool = 0; pool < NUM_POOLS; pool++) begin : g_pool
    localparam int unsigned WORDS = POOL_WORDS[pool];
    localparam int unsigned TOP_CLASS = int'(POOL_TOP[pool]);
    localparam int unsigned BLOCK_ADDR_W = $clog2(WORDS);
    localparam int unsigned PAGE_COUNT_W = $clog2((WORDS >> TOP_CLASS) + 1);

    logic [     NUM_VRF-1:0][PAGE_COUNT_W-1:0] pool_owned;
    logic [PAGE_COUNT_W-1:0]                   pages_free;
    logic [BLOCK_ADDR_W-1:0]                   rsp_addr;

    assign pool_alloc_start[pool] = alloc_busy_q && !alloc_sent_q && (alloc_req_q.pool == pool_e'(pool))
                                    && pool_idle[pool] && pool_can_alloc[pool];
    assign pool_free_start[pool]  = reclaim_valid && (reclaim_head.pool == pool_e'(pool)) && pool_idle[pool]
                                    && !pool_alloc_start[pool];

    chn_alloc_pool #(
        .WORDS         (WORDS),
        .TOP_CLASS     (TOP_CLASS),
        .NUM_VRF       (NUM_VRF),
        .RESERVED_PAGES(POOL_RESERVED[pool])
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
    assign free_pages[pool]    = PAGES_W'(pages_free);
    assign free_words[pool]    = WORDS_W'(pages_free) << TOP_CLASS;

    for (genvar vrf = 0; vrf < NUM_VRF; vrf++) begin : g_vrf
      assign owned_pages[vrf][pool] = PAGES_W'(pool_owned[vrf]);
      assign owned_words[vrf][pool] = WORDS_W'(pool_owned[vrf]) << TOP_CLASS;
    end
  end

  // ===========================================================================
  // Holds
  // ===========================================================================

  logic        [NUM_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] held_words;
  pool_words_t                                           pool_held_words;

  chn_alloc_charge #(
      .NUM_VRF(NUM_VRF),
      .PAGES_W(PAGES_W)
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
      .free_pages     (free_pages),
      .hold_take      (hold_take),
      .hold_give      (hold_give),
      .held_words     (held_words),
      .pool_held_words(pool_held_words)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    alloc_regs_vrf_live    = '0;
    alloc_regs_vrf_charged = '0;
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      alloc_regs_vrf_live[vrf]    = owned_words[vrf];
      alloc_regs_vrf_charged[vrf] = held_words[vrf];
    end
  end

  assign alloc_regs_pool_free    = free_words;
  assign alloc_regs_pool_live    = live_words;
  assign alloc_regs_pool_charged = pool_held_words;

endmodule
