// =============================================================================
// chn_merge_bind.sv : binds the merge engine checker
// =============================================================================

bind chn_merge chn_merge_chk u_merge_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .delta_merge_valid     (delta_merge_valid),
    .delta_merge_idx       (delta_merge_idx),
    .merge_delta_take      (merge_delta_take),
    .merge_delta_retire    (merge_delta_retire),
    .merge_delta_retire_idx(merge_delta_retire_idx),
    .merge_regs_done       (merge_regs_done),
    .seq_busy              (seq_busy),
    .merge_fe_want         (merge_fe_want),
    .merge_ram_req         (merge_ram_req),
    .ram_merge_pop         (ram_merge_pop),
    .ramq_push_valid       (ramq_push_valid),
    .ramq_push_req         (ramq_push_req),
    .ramq_push_ready       (ramq_push_ready),
    .seq_commit_push       (seq_commit_push),
    .ramq_barrier          (ramq_barrier),
    .cover_ramq_push_valid (cover_ramq_push_valid),
    .seq_ramq_push_valid   (seq_ramq_push_valid),
    .cover_busy            (cover_seq_busy),
    .cover_ram             (seq_cover_ram),
    .cover_push_valid      (build_cover_push_valid),
    .cover_push_ready      (u_cover.pending_push_ready),
    .merge_alloc_req_valid (merge_alloc_req_valid),
    .alloc_merge_req_ready (alloc_merge_req_ready),
    .merge_alloc_req       (merge_alloc_req),
    .alloc_merge_rsp_valid (alloc_merge_rsp_valid),
    .merge_alloc_free_valid(merge_alloc_free_valid),
    .alloc_merge_free_ready(alloc_merge_free_ready),
    .merge_alloc_free      (merge_alloc_free)
);
