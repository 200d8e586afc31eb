// =============================================================================
// chn_ecmp_pipe_bind.sv : binds the resolve pipeline checker
// =============================================================================

bind chn_ecmp_pipe chn_ecmp_pipe_chk u_pipe_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_group_base      (cfg_group_base),
    .fe_pipe_slot_s1     (fe_pipe_slot_s1),
    .fe_maint_grant      (fe_maint_grant),
    .maint_fe_req        (maint_fe_req),
    .access_valid_s1     (access_valid_s1),
    .group_en_s2         (group_en_s2),
    .bucket_en_s5        (bucket_en_s5),
    .pipe_maint_rsp_valid(pipe_maint_rsp_valid),
    .lookup_rsp_valid    (lookup_rsp_valid),
    .lookup_rsp_resolved (lookup_rsp_resolved),
    .lookup_rsp_group    (lookup_rsp_group),
    .lookup_rsp_nh       (lookup_rsp_nh),
    .lookup_rsp_tag      (lookup_rsp_tag),
    .pipe_regs_resolved  (pipe_regs_resolved),
    .pipe_regs_unresolved(pipe_regs_unresolved)
);
