// =============================================================================
// chn_lpm6_alloc_chk.sv : IPv6 allocator handshake and quota assertions
// =============================================================================

module chn_lpm6_alloc_chk
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF       = 16,
    parameter int unsigned POOL_SHIFT    = 0,
    parameter int unsigned RECLAIM_DEPTH = 8,
    parameter int unsigned PAGES_W       = L6_PAGES_W
) (
    input logic                                                                        clk,
    input logic                                                                        rst_n,
    input logic                                                                        init_done,
    input logic           [                MAX_VRF-1:0][   L6_FRAC_W-1:0]              cfg_vrf_min,
    input logic           [                MAX_VRF-1:0][   L6_FRAC_W-1:0]              cfg_vrf_max,
    input logic                                                                        upd_alloc_charge_valid,
    input logic           [                  VRF_W-1:0]                                upd_alloc_charge_vrf,
    input logic           [               L6_LEN_W-1:0]                                upd_alloc_charge_len,
    input logic                                                                        charge_accept,
    input logic                                                                        charge_snapshot,
    input logic                                                                        alloc_upd_charge_done,
    input status_e                                                                     alloc_upd_charge_code,
    input logic                                                                        merge_alloc_release_valid,
    input logic           [                  VRF_W-1:0]                                merge_alloc_release_vrf,
    input l6_pool_pages_t                                                              merge_alloc_release_pages,
    input logic                                                                        merge_alloc_req_valid,
    input logic                                                                        alloc_merge_req_ready,
    input l6_alloc_req_t                                                               merge_alloc_req,
    input logic                                                                        alloc_merge_rsp_valid,
    input logic           [           L6_NUM_POOLS-1:0]                                alloc_merge_lent,
    input logic                                                                        alloc_merge_quiet,
    input logic                                                                        merge_alloc_free_valid,
    input logic                                                                        alloc_merge_free_ready,
    input l6_free_req_t                                                                merge_alloc_free,
    input logic           [                NUM_VRF-1:0][L6_NUM_POOLS-1:0][PAGES_W-1:0] owned_pages,
    input logic           [                NUM_VRF-1:0][L6_NUM_POOLS-1:0][PAGES_W-1:0] held_pages,
    input logic           [           L6_NUM_POOLS-1:0][     PAGES_W-1:0]              free_pages,
    input logic           [$clog2(RECLAIM_DEPTH+1)-1:0]                                reclaim_count
);

  localparam int unsigned POOLS = L6_NUM_POOLS;
  localparam int unsigned CHARGE_BOUND = 16;
  localparam int unsigned ALLOC_BOUND = 4096;

  function automatic longint pool_pages(input int unsigned pool);
    return longint'(l6_pool_words(pool, POOL_SHIFT)) >> l6_pool_top(pool);
  endfunction

  // Maximum in pages, written from the specification's formula
  function automatic longint max_pages(input logic [L6_FRAC_W-1:0] fraction, input int unsigned pool);
    longint capped;
    capped = (fraction > 256) ? 256 : longint'(fraction);
    return (capped * pool_pages(pool)) / 256;
  endfunction

  // Minimum in pages, over the pool less its reserve and the shared empty page of LF1
  function automatic longint min_pages(input logic [L6_FRAC_W-1:0] fraction, input int unsigned pool);
    longint capped;
    capped = (fraction > 256) ? 256 : longint'(fraction);
    return (capped * (pool_pages(pool) - ((pool == L6_POOL_LF1) ? 2 : 1))) / 256;
  endfunction

  // ===========================================================================
  // Derived state
  // ===========================================================================

  logic alloc_fire;
  logic free_fire;
  int   outstanding;

  assign alloc_fire = merge_alloc_req_valid && alloc_merge_req_ready;
  assign free_fire  = merge_alloc_free_valid && alloc_merge_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(alloc_fire) - int'(alloc_merge_rsp_valid);
    end
  end

  // Every pool balances its pages, with a lent reserve page counted apart
  logic [POOLS-1:0] pages_balance;

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      longint owned;
      owned = 0;
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        owned += longint'(owned_pages[vrf][pool]);
      end
      pages_balance[pool] = (owned + longint'(free_pages[pool]) + longint'(alloc_merge_lent[pool]) ==
                             pool_pages(pool) - ((pool == L6_POOL_LF1) ? 1 : 0));
    end
  end

  // The maximum in effect is the one sampled when the request was taken
  l6_pool_pages_t                 request_hold;
  logic           [    VRF_W-1:0] request_vrf;
  logic           [L6_FRAC_W-1:0] request_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_hold <= '0;
      request_vrf  <= '0;
      request_max  <= '0;
    end else begin
      if (charge_accept) begin
        request_hold <= l6_hold_pages(upd_alloc_charge_len);
        request_vrf  <= upd_alloc_charge_vrf;
        request_max  <= cfg_vrf_max[upd_alloc_charge_vrf];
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
      if (request_hold[pool] != '0 && int'(request_vrf) < NUM_VRF &&
          longint'(owned_pages[request_vrf][pool]) + longint'(held_pages[request_vrf][pool]) +
          longint'(request_hold[pool]) > max_pages(
              request_max, pool
          )) begin
        grant_above_max = 1'b1;
      end
      if (merge_alloc_release_valid && int'(merge_alloc_release_vrf) < NUM_VRF &&
          longint'(merge_alloc_release_pages[pool]) > longint'(held_pages[merge_alloc_release_vrf][pool])) begin
        release_above_held = 1'b1;
      end
    end
  end

  // The code of a charge by the specification's rule, from the counts of the
  // cycle in which the charge reads them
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
        longint claims;
        longint free_now;
        if (request_hold[pool] == '0 || int'(request_vrf) >= NUM_VRF) continue;
        if (longint'(owned_pages[request_vrf][pool]) + longint'(request_hold[pool]) > max_pages(
                request_max, pool
            )) begin
          quota = 1'b1;
        end
        if (longint'(owned_pages[request_vrf][pool]) + longint'(held_pages[request_vrf][pool]) +
            longint'(request_hold[pool]) > max_pages(
                request_max, pool
            )) begin
          full = 1'b1;
        end
        claims = 0;
        for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
          longint held_after;
          longint unmet;
          held_after = longint'(held_pages[vrf][pool]) + ((vrf == int'(request_vrf)) ? longint'(request_hold[pool]) : 0);
          unmet = min_pages(cfg_vrf_min[vrf], pool) - longint'(owned_pages[vrf][pool]);
          if (unmet < 0) unmet = 0;
          claims += (held_after > unmet) ? held_after : unmet;
        end
        free_now = longint'(free_pages[pool]) + longint'(alloc_merge_lent[pool]);
        if (free_now < 1 + claims) full = 1'b1;
      end
      expected_code_q <= quota ? STS_QUOTA : (full ? STS_FULL : STS_OK);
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
  assert property (alloc_fire |-> int'(merge_alloc_req.pool) < POOLS && int'(merge_alloc_req.vrf) < NUM_VRF &&
                   merge_alloc_req.size_class <= l6_pool_top(
      int'(merge_alloc_req.pool)
  ));
  a_free_legal :
  assert property (free_fire |-> int'(merge_alloc_free.pool) < POOLS && int'(merge_alloc_free.vrf) < NUM_VRF &&
                   merge_alloc_free.size_class <= l6_pool_top(
      int'(merge_alloc_free.pool)
  ));
  a_rsp_requested :
  assert property (alloc_merge_rsp_valid |-> outstanding == 1);
  a_alloc_answered :
  assert property (alloc_fire |-> ##[1:ALLOC_BOUND] alloc_merge_rsp_valid);
  a_reclaim_full :
  assert property (int'(reclaim_count) == RECLAIM_DEPTH |-> !alloc_merge_free_ready);
  a_quiet :
  assert property (alloc_merge_quiet |-> reclaim_count == '0);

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
  a_charge_vrf :
  assert property (upd_alloc_charge_valid |-> int'(upd_alloc_charge_vrf) < NUM_VRF);
  a_release_vrf :
  assert property (merge_alloc_release_valid |-> int'(merge_alloc_release_vrf) < NUM_VRF);

  // No grant above the maximum in effect, no release above the hold
  a_charge_rule :
  assert property (alloc_upd_charge_done |-> alloc_upd_charge_code == expected_code_q);

  a_grant_within_max :
  assert property (alloc_upd_charge_done && alloc_upd_charge_code == STS_OK |-> !grant_above_max);
  a_release_within_held :
  assert property (merge_alloc_release_valid |-> !release_above_held);

  // Accounting
  a_pages_balance :
  assert property (init_done |-> &pages_balance);

endmodule
