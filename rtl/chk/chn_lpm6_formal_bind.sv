// =============================================================================
// chn_lpm6_formal_bind.sv : binds the IPv6 proof property checkers
// =============================================================================

bind chn_upd_proc chn_lpm6_upd_formal_chk #(
    .NUM_VRF(NUM_VRF)
) u_lpm6_upd_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_valid(queue_valid),
    .pick(pick),
    .pick_vrf(pick_vrf),
    .sts_tvalid(sts_tvalid),
    .sts_tready(sts_tready),
    .upd_delta_dec_valid(upd_delta_dec_valid),
    .delta_upd_dec_done(delta_upd_dec_done),
    .upd_alloc_charge_valid(upd_alloc_charge_valid),
    .alloc_upd_charge_done(alloc_upd_charge_done)
);

bind chn_chunk_stage chn_lpm6_ram_token_chk #(
    .OFFSET(0)
) u_lpm6_chunk_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(level_in.slot.token),
    .init(1'b0),
    .ram_write(chunk_req_en && chunk_req_write),
    .pop(chunk_merge_pop),
    .req_valid(merge_chunk_req.valid)
);

bind chn_chunk_stage chn_lpm6_ram_token_chk #(
    .OFFSET(0)
) u_lpm6_cover_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(level_in.slot.token),
    .init(1'b0),
    .ram_write(cover_req_en && cover_req_write),
    .pop(cover_merge_pop),
    .req_valid(merge_cover_req.valid)
);

bind chn_chunk_stage chn_lpm6_ram_token_chk #(
    .OFFSET(4)
) u_lpm6_leaf_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(level_in.slot.token),
    .init(1'b0),
    .ram_write(leaf_req_en && leaf_req_write),
    .pop(leaf_merge_pop),
    .req_valid(merge_leaf_req.valid)
);

bind chn_l1_stage chn_lpm6_ram_token_chk #(
    .OFFSET(0)
) u_lpm6_g1_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(slot_s1.token),
    .init(init_busy),
    .ram_write(g1_req_en && g1_req_write),
    .pop(g1_merge_pop),
    .req_valid(merge_g1_req.valid)
);

bind chn_l1_stage chn_lpm6_ram_token_chk #(
    .OFFSET(4)
) u_lpm6_lf1_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(slot_s1.token),
    .init(init_lf1_pending),
    .ram_write(lf1_req_en && lf1_req_write),
    .pop(lf1_merge_pop),
    .req_valid(merge_lf1_req.valid)
);

bind chn_resolve chn_lpm6_ram_token_chk #(
    .OFFSET(0)
) u_lpm6_def_token_chk (
    .clk(clk),
    .rst_n(rst_n),
    .token_in(level_in.slot.token),
    .init(1'b0),
    .ram_write(def_merge_pop && merge_def_req.write),
    .pop(def_merge_pop),
    .req_valid(merge_def_req.valid)
);

bind chn_lpm6_merge chn_lpm6_merge_commit_chk u_lpm6_merge_commit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(intake_seq_start),
    .run_done(seq_intake_done),
    .busy(busy_q),
    .commit_push(u_store.commit_push)
);

bind chn_alloc chn_lpm6_alloc_formal_chk #(
    .NUM_VRF       (NUM_VRF),
    .POOLS         (POOLS),
    .POOL_WORDS    (POOL_WORDS),
    .POOL_CLASS    (POOL_CLASS),
    .PAGES_W       (COUNT_W),
    .RECLAIM_CYCLES(RECLAIM_CYCLES)
) u_lpm6_alloc_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .cfg_pool_min (cfg_pool_min),
    .cfg_pool_max (cfg_pool_max),
    .charge_valid (upd_alloc_charge_valid),
    .release_valid(merge_alloc_release_valid),
    .release_vrf  (merge_alloc_release_vrf),
    .release_pages(merge_alloc_release_pages),
    .req_valid    (merge_alloc_req_valid),
    .req_ready    (alloc_merge_req_ready),
    .req          (merge_alloc_req),
    .alloc_busy   (alloc_busy_q),
    .rsp_valid    (alloc_merge_rsp_valid),
    .rsp_addr     (alloc_merge_rsp_addr),
    .free_valid   (merge_alloc_free_valid),
    .free_ready   (alloc_merge_free_ready),
    .free_pool    (merge_alloc_free.pool),
    .free_class   (merge_alloc_free.size_class),
    .free_addr    (merge_alloc_free.addr),
    .lent         (alloc_merge_lent),
    .vrf_owned    (alloc_regs_vrf_live),
    .vrf_held     (alloc_regs_vrf_charged),
    .pool_free    (alloc_regs_pool_free)
);
