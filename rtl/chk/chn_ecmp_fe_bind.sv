// =============================================================================
// chn_ecmp_fe_bind.sv : binds the resolver front end checker
// =============================================================================

bind chn_ecmp_fe chn_ecmp_fe_chk #(
    .CREDITS(CREDITS)
) u_fe_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lookup_req_valid    (lookup_req_valid),
    .lookup_req_ready    (lookup_req_ready),
    .lookup_req_nh       (lookup_req_nh),
    .lookup_req_hash     (lookup_req_hash),
    .lookup_req_tag      (lookup_req_tag),
    .lookup_credit_return(lookup_credit_return),
    .cfg_port_weight     (cfg_port_weight),
    .cfg_maint_share     (cfg_maint_share),
    .maint_fe_want       (maint_fe_want),
    .fe_maint_grant      (fe_maint_grant),
    .slot_valid          (fe_pipe_slot_s1.valid),
    .fe_regs_accept      (fe_regs_accept),
    .run_q               (run_q),
    .port_in_valid       (port_in_valid),
    .port_held_count     (port_held_count),
    .queue_push_ready    (queue_push_ready),
    .queue_count         (queue_count),
    .port_eligible       (port_eligible),
    .arb_grant_onehot    (arb_grant_onehot),
    .credit_count        (credit_count)
);
