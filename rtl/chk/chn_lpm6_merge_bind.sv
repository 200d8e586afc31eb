// =============================================================================
// chn_lpm6_merge_bind.sv : binds the IPv6 merge engine checker
// =============================================================================

bind chn_lpm6_merge chn_lpm6_merge_chk u_lpm6_merge_chk (
    .clk(clk),
    .rst_n(rst_n),
    .delta_merge_valid(delta_merge_valid),
    .merge_delta_take(merge_delta_take),
    .merge_delta_retire(merge_delta_retire),
    .merge_regs_done(merge_regs_done),
    .busy(busy_q),
    .long_held(long_held_q),
    .offer_long(l6_long_entry(delta_merge_route.len)),
    .merge_delta_round_start(merge_delta_round_start),
    .ramq_idle(ramq_idle),
    .ramq_count(ramq_count),
    .token_quiet(token_quiet),
    .fe_merge_grant(fe_merge_grant),
    .merge_fe_want(merge_fe_want),
    .commit_push(u_store.commit_push),
    .store_push_valid(store_ramq_push_valid),
    .store_push(store_ramq_push),
    .seq_push_valid(seq_ramq_push_valid),
    .seq_push(seq_ramq_push),
    .cover_push_valid(cover_ramq_push_valid),
    .cover_push(cover_ramq_push),
    .merge_alloc_req_valid(merge_alloc_req_valid),
    .alloc_merge_req_ready(alloc_merge_req_ready),
    .merge_alloc_req(merge_alloc_req),
    .merge_alloc_free_valid(merge_alloc_free_valid),
    .store_node_start(u_store.state_q == u_store.ST_IDLE && seq_store_start && seq_store_cmd.kind != M6_STORE_COMMIT),
    .store_lent(u_store.segment_lent_q || u_store.chunk_lent_q),
    .alloc_merge_lent(alloc_merge_lent),
    .alloc_merge_free_ready(alloc_merge_free_ready),
    .merge_alloc_free(merge_alloc_free)
);
