// =============================================================================
// chn_alloc_bind.sv : binds the allocator checker
// =============================================================================

bind chn_alloc chn_alloc_chk #(
    .NUM_VRF      (NUM_VRF),
    .LF1_WORDS    (LF1_WORDS),
    .C2_WORDS     (C2_WORDS),
    .LF2_WORDS    (LF2_WORDS),
    .C3_WORDS     (C3_WORDS),
    .LF3_WORDS    (LF3_WORDS),
    .RECLAIM_DEPTH(RECLAIM_DEPTH)
) u_alloc_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .init_done                (init_done),
    .cfg_pool_max             (cfg_pool_max),
    .upd_alloc_charge_valid   (upd_alloc_charge_valid),
    .upd_alloc_charge_vrf     (upd_alloc_charge_vrf),
    .upd_alloc_charge_len     (upd_alloc_charge_len),
    .charge_accept            (u_charge.accept),
    .alloc_upd_charge_done    (alloc_upd_charge_done),
    .alloc_upd_charge_code    (alloc_upd_charge_code),
    .merge_alloc_release_valid(merge_alloc_release_valid),
    .merge_alloc_release_vrf  (merge_alloc_release_vrf),
    .merge_alloc_release_pages(merge_alloc_release_pages),
    .merge_alloc_req_valid    (merge_alloc_req_valid),
    .alloc_merge_req_ready    (alloc_merge_req_ready),
    .merge_alloc_req          (merge_alloc_req),
    .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
    .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
    .alloc_merge_rsp_page     (alloc_merge_rsp_page),
    .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
    .alloc_merge_lent         (alloc_merge_lent),
    .alloc_merge_quiet        (alloc_merge_quiet),
    .merge_alloc_free_valid   (merge_alloc_free_valid),
    .alloc_merge_free_ready   (alloc_merge_free_ready),
    .merge_alloc_free         (merge_alloc_free),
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
    .reclaim_count            (u_reclaim.count_q)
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
