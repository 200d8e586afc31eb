// =============================================================================
// chn_reloc_bind.sv : binds the reserve copy-back checker
// =============================================================================

bind chn_merge_reloc chn_reloc_chk u_reloc_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .reloc_start           (reloc_start),
    .reloc_rec             (reloc_rec),
    .reloc_vrf             (reloc_vrf),
    .alloc_merge_lent      (alloc_merge_lent),
    .reloc_done            (reloc_done),
    .reloc_busy            (reloc_busy),
    .reloc_ramq_push_valid (reloc_ramq_push_valid),
    .reloc_ramq_push_req   (reloc_ramq_push_req),
    .ramq_seq_count        (ramq_seq_count),
    .ramq_seq_barrier      (ramq_seq_barrier),
    .reloc_commit_push     (reloc_commit_push),
    .reloc_alloc_req_valid (reloc_alloc_req_valid),
    .alloc_merge_req_ready (alloc_merge_req_ready),
    .reloc_alloc_req       (reloc_alloc_req),
    .alloc_merge_rsp_valid (alloc_merge_rsp_valid),
    .reloc_alloc_free_valid(reloc_alloc_free_valid),
    .alloc_merge_free_ready(alloc_merge_free_ready),
    .reloc_alloc_free      (reloc_alloc_free)
);
