// =============================================================================
// chn_lpm6_alloc.sv : block allocator of the 29 IPv6 trie pools
// =============================================================================

module chn_lpm6_alloc
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned POOL_SHIFT = 0
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Only the VRF limits are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input l6_config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit charges
    input  logic                   upd_alloc_charge_valid,
    input  logic    [   VRF_W-1:0] upd_alloc_charge_vrf,
    input  logic    [L6_LEN_W-1:0] upd_alloc_charge_len,
    output logic                   alloc_upd_charge_done,
    output status_e                alloc_upd_charge_code,

    // Release at retirement
    input logic                       merge_alloc_release_valid,
    input logic           [VRF_W-1:0] merge_alloc_release_vrf,
    input l6_pool_pages_t             merge_alloc_release_pages,

    // Merge engine blocks
    input  logic                             merge_alloc_req_valid,
    output logic                             alloc_merge_req_ready,
    input  l6_alloc_req_t                    merge_alloc_req,
    output logic                             alloc_merge_rsp_valid,
    output logic          [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                             alloc_merge_rsp_page,
    output logic                             alloc_merge_rsp_lent,
    output logic          [L6_NUM_POOLS-1:0] alloc_merge_lent,
    output logic                             alloc_merge_quiet,
    input  logic          [L6_NUM_POOLS-1:0] merge_alloc_credit_valid,
    input  logic          [       VRF_W-1:0] merge_alloc_credit_vrf,
    output logic          [L6_NUM_POOLS-1:0] alloc_merge_credit,
    input  logic                             merge_alloc_free_valid,
    output logic                             alloc_merge_free_ready,
    input  l6_free_req_t                     merge_alloc_free,

    // Pool query for the registers, two cycles after the select
    input  l6_pool_t                  regs_alloc_query_pool,
    input  logic     [     VRF_W-1:0] regs_alloc_query_vrf,
    output logic     [L6_PAGES_W-1:0] alloc_regs_pool_free_pages,
    output logic     [L6_PAGES_W-1:0] alloc_regs_pool_owned_pages,
    output logic     [L6_PAGES_W-1:0] alloc_regs_pool_held_pages
);

  // ===========================================================================
  // Pool geometry
  // ===========================================================================

  localparam int unsigned POOLS = L6_NUM_POOLS;
  localparam int unsigned VRF_IDX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned RECLAIM_DEPTH = 8;
  localparam int unsigned PAGES_W = L6_PAGES_W;

  // LF1 word 0 is the shared EMPTY segment, so its whole page stays out
  function automatic int unsigned pool_reserved(input int unsigned pool);
    return (pool == L6_POOL_LF1) ? 1 : 0;
  endfunction

  // ===========================================================================
  // Allocation request
  // ===========================================================================

  logic                                             alloc_busy_q;
  logic                                             alloc_sent_q;
  l6_alloc_req_t                                    alloc_req_q;
  logic                                             init_done_q;
  logic          [      POOLS-1:0]                  pool_init_done;
  logic          [      POOLS-1:0]                  pool_idle;
  logic          [      POOLS-1:0]                  pool_settled;
  logic          [      POOLS-1:0]                  pool_can_alloc;
  logic          [      POOLS-1:0]                  pool_alloc_start;
  logic          [      POOLS-1:0]                  pool_free_start;
  logic          [      POOLS-1:0]                  pool_rsp_valid;
  logic          [      POOLS-1:0][POOL_ADDR_W-1:0] pool_rsp_addr;
  logic          [      POOLS-1:0]                  pool_rsp_page;
  logic          [      POOLS-1:0]                  pool_rsp_lent;
  logic                                             rsp_valid_q;
  logic          [POOL_ADDR_W-1:0]                  rsp_addr_q;
  logic                                             rsp_page_q;
  logic                                             rsp_lent_q;
  logic                                             alloc_fire;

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

  logic         reclaim_push_ready;
  logic         reclaim_valid;
  logic         reclaim_pop;
  logic         reclaim_drop;
  logic         reclaim_empty;
  l6_free_req_t reclaim_head;

  chn_lpm6_alloc_reclaim #(
      .DEPTH(RECLAIM_DEPTH),
      .DELAY(L6_RECLAIM_DELAY)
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
  assign reclaim_drop           = reclaim_valid && (reclaim_head.pool >= l6_pool_t'(POOLS));
  assign reclaim_pop            = (|pool_free_start) || reclaim_drop;
  assign alloc_merge_quiet      = reclaim_empty && (&pool_settled);

  // ===========================================================================
  // Pools
  // ===========================================================================

  logic [NUM_VRF-1:0][  POOLS-1:0][PAGES_W-1:0] owned_pages;
  logic [  POOLS-1:0][PAGES_W-1:0]              free_pages;
  logic [  POOLS-1:0][NUM_VRF-1:0]              hold_take;
  logic [  POOLS-1:0][NUM_VRF-1:0]              hold_give;
  logic                                         credit_in_range;

  assign credit_in_range = int'(merge_alloc_credit_vrf) < NUM_VRF;

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    localparam int unsigned WORDS = l6_pool_words(pool, POOL_SHIFT);
    localparam int unsigned TOP_CLASS = int'(l6_pool_top(pool));
    localparam int unsigned BLOCK_ADDR_W = $clog2(WORDS);
    localparam int unsigned PAGE_COUNT_W = $clog2((WORDS >> TOP_CLASS) + 1);

    logic [     NUM_VRF-1:0][PAGE_COUNT_W-1:0] pool_owned;
    logic [PAGE_COUNT_W-1:0]                   pages_free;
    logic [BLOCK_ADDR_W-1:0]                   rsp_addr;
    // Live words are counted by the registers of the IPv4 engine only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     WORDS_W-1:0]                   live_words;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pool_alloc_start[pool] = alloc_busy_q && !alloc_sent_q && (alloc_req_q.pool == l6_pool_t'(pool)) &&
        pool_idle[pool] && pool_can_alloc[pool];
    assign pool_free_start[pool] = reclaim_valid && (reclaim_head.pool == l6_pool_t'(pool)) && pool_idle[pool] &&
        !pool_alloc_start[pool];

    chn_alloc_pool #(
        .WORDS         (WORDS),
        .TOP_CLASS     (TOP_CLASS),
        .NUM_VRF       (NUM_VRF),
        .RESERVED_PAGES(pool_reserved(pool))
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
        .live_words  (live_words)
    );

    assign pool_rsp_addr[pool] = POOL_ADDR_W'(rsp_addr);
    assign free_pages[pool]    = PAGES_W'(pages_free);

    for (genvar vrf = 0; vrf < NUM_VRF; vrf++) begin : g_vrf
      assign owned_pages[vrf][pool] = PAGES_W'(pool_owned[vrf]);
    end
  end

  // ===========================================================================
  // Holds
  // ===========================================================================

  logic [NUM_VRF-1:0][POOLS-1:0][PAGES_W-1:0] held_pages;

  chn_lpm6_alloc_charge #(
      .NUM_VRF   (NUM_VRF),
      .POOL_SHIFT(POOL_SHIFT),
      .PAGES_W   (PAGES_W)
  ) u_charge (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_vrf_min  (cfg.vrf_min),
      .cfg_vrf_max  (cfg.vrf_max),
      .charge_valid (upd_alloc_charge_valid),
      .charge_vrf   (upd_alloc_charge_vrf),
      .charge_len   (upd_alloc_charge_len),
      .charge_done  (alloc_upd_charge_done),
      .charge_code  (alloc_upd_charge_code),
      .release_valid(merge_alloc_release_valid),
      .release_vrf  (merge_alloc_release_vrf),
      .release_pages(merge_alloc_release_pages),
      .owned_pages  (owned_pages),
      .free_pages   (free_pages),
      .pool_lent    (alloc_merge_lent),
      .hold_take    (hold_take),
      .hold_give    (hold_give),
      .held_pages   (held_pages)
  );

  // ===========================================================================
  // Pool query
  // ===========================================================================

  logic [PAGES_W-1:0]              query_free_q;
  logic [NUM_VRF-1:0][PAGES_W-1:0] query_owned_q;
  logic [NUM_VRF-1:0][PAGES_W-1:0] query_held_q;
  logic [  VRF_W-1:0]              query_vrf_q;

  // Pool select first, then VRF select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_free_q  <= '0;
      query_owned_q <= '0;
      query_held_q  <= '0;
      query_vrf_q   <= '0;
    end else begin
      query_vrf_q   <= regs_alloc_query_vrf;
      query_free_q  <= '0;
      query_owned_q <= '0;
      query_held_q  <= '0;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (regs_alloc_query_pool == l6_pool_t'(pool)) begin
          query_free_q <= free_pages[pool];
          for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
            query_owned_q[vrf] <= owned_pages[vrf][pool];
            query_held_q[vrf]  <= held_pages[vrf][pool];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_regs_pool_free_pages  <= '0;
      alloc_regs_pool_owned_pages <= '0;
      alloc_regs_pool_held_pages  <= '0;
    end else begin
      alloc_regs_pool_free_pages  <= query_free_q;
      alloc_regs_pool_owned_pages <= '0;
      alloc_regs_pool_held_pages  <= '0;
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        if (query_vrf_q == VRF_W'(vrf)) begin
          alloc_regs_pool_owned_pages <= query_owned_q[vrf];
          alloc_regs_pool_held_pages  <= query_held_q[vrf];
        end
      end
    end
  end

endmodule
