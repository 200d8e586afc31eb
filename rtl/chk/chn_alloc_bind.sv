// =============================================================================
// chn_alloc_bind.sv : binds the allocator checker
// =============================================================================

// Each engine's allocator passes its own layout and quota rule
bind chn_alloc chn_alloc_chk #(
    .NUM_VRF       (NUM_VRF),
    .POOLS         (POOLS),
    .POOL_WORDS    (POOL_WORDS),
    .POOL_CLASS    (POOL_CLASS),
    .RECLAIM_DEPTH (RECLAIM_DEPTH),
    .RECLAIM_CYCLES(RECLAIM_CYCLES),
    .PAGE_QUOTA    (PAGE_QUOTA),
    .CHARGE_LEN_W  (CHARGE_LEN_W),
    .HOLD_PAGES_W  (HOLD_PAGES_W),
    .COUNT_W       (COUNT_W),
    .POOL_SEL_W    (POOL_SEL_W),
    .LIMIT_W       ($bits(limit_t))
) u_alloc_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .init_done                (init_done),
    .cfg_pool_min             (cfg_pool_min),
    .cfg_pool_max             (cfg_pool_max),
    .upd_alloc_charge_valid   (upd_alloc_charge_valid),
    .upd_alloc_charge_vrf     (upd_alloc_charge_vrf),
    .upd_alloc_charge_len     (upd_alloc_charge_len),
    .charge_accept            (u_charge.accept),
    .charge_snapshot          (u_charge.valid_q[1]),
    .alloc_upd_charge_done    (alloc_upd_charge_done),
    .alloc_upd_charge_code    (alloc_upd_charge_code),
    .merge_alloc_release_valid(merge_alloc_release_valid),
    .merge_alloc_release_vrf  (merge_alloc_release_vrf),
    .merge_alloc_release_pages(merge_alloc_release_pages),
    .merge_alloc_req_valid    (merge_alloc_req_valid),
    .alloc_merge_req_ready    (alloc_merge_req_ready),
    .merge_alloc_req_vrf      (merge_alloc_req.vrf),
    .merge_alloc_req_pool     (merge_alloc_req.pool),
    .merge_alloc_req_class    (merge_alloc_req.size_class),
    .merge_alloc_req_mode     (merge_alloc_req.mode),
    .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
    .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
    .alloc_merge_rsp_page     (alloc_merge_rsp_page),
    .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
    .alloc_merge_lent         (alloc_merge_lent),
    .alloc_merge_quiet        (alloc_merge_quiet),
    .merge_alloc_free_valid   (merge_alloc_free_valid),
    .alloc_merge_free_ready   (alloc_merge_free_ready),
    .merge_alloc_free_vrf     (merge_alloc_free.vrf),
    .merge_alloc_free_pool    (merge_alloc_free.pool),
    .merge_alloc_free_class   (merge_alloc_free.size_class),
    .merge_alloc_free_addr    (merge_alloc_free.addr),
    // The allocator sees no merge steps. The merge engine's checker holds the
    // reserve check in the core, and the allocator testbench drives this port.
    .merge_step_busy          (|alloc_merge_lent),
    .alloc_regs_vrf_live      (alloc_regs_vrf_live),
    .alloc_regs_vrf_charged   (alloc_regs_vrf_charged),
    .alloc_regs_pool_free     (alloc_regs_pool_free),
    .alloc_regs_pool_live     (alloc_regs_pool_live),
    .alloc_regs_pool_charged  (alloc_regs_pool_charged),
    .reclaim_pop              (reclaim_pop),
    .reclaim_age              (u_reclaim.pop_age),
    .reclaim_count            (u_reclaim.count_q),
    .charge_held_excess       (u_charge.held_excess_s7),
    .charge_pool_full         (|u_charge.full)
);

bind chn_alloc_pool chn_alloc_pool_chk u_pool_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_q       (state_q),
    .free_start    (free_start),
    .free_in_lent  (free_in_lent),
    .swap_reserve  (swap_reserve),
    .prev_used     ((state_q == ST_FREE_DATA) && buddy_joins && !buddy_is_head_q),
    .prev_unwritten(u_prev_ram.rsp_unwritten)
);
