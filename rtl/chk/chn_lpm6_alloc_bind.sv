// =============================================================================
// chn_lpm6_alloc_bind.sv : checker binding for the IPv6 allocator
// =============================================================================

bind chn_lpm6_alloc chn_lpm6_alloc_chk #(
    .NUM_VRF      (NUM_VRF),
    .POOL_SHIFT   (POOL_SHIFT),
    .RECLAIM_DEPTH(RECLAIM_DEPTH),
    .PAGES_W      (PAGES_W)
) u_alloc_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .init_done                (init_done),
    .cfg_vrf_min              (cfg.vrf_min),
    .cfg_vrf_max              (cfg.vrf_max),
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
    .merge_alloc_req          (merge_alloc_req),
    .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
    .alloc_merge_lent         (alloc_merge_lent),
    .alloc_merge_quiet        (alloc_merge_quiet),
    .merge_alloc_free_valid   (merge_alloc_free_valid),
    .alloc_merge_free_ready   (alloc_merge_free_ready),
    .merge_alloc_free         (merge_alloc_free),
    .owned_pages              (owned_pages),
    .held_pages               (held_pages),
    .free_pages               (free_pages),
    .reclaim_count            (u_reclaim.count_q)
);
