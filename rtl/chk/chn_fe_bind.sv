// =============================================================================
// chn_fe_bind.sv : binds the front end checker
// =============================================================================

// Parameters come from each bound instance, so the front end of either engine
// is checked with its own widths
bind chn_fe chn_fe_chk #(
    .NUM_PORTS    (NUM_PORTS),
    .RPF          (RPF),
    .CREDITS      (CREDITS),
    .LOOKUP_ADDR_W(LOOKUP_ADDR_W),
    .MERGE_SHARE_W(MERGE_SHARE_W),
    .SLOT_W       ($bits(fe_slot_s1)),
    .SOURCE_FIELDS(SOURCE_FIELDS)
) u_fe_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .lookup_req_valid    (lookup_req_valid),
    .lookup_req_ready    (lookup_req_ready),
    .lookup_req_vrf      (lookup_req_vrf),
    .lookup_req_addr     (lookup_req_addr),
    .lookup_req_src      (lookup_req_src),
    .lookup_req_in_port  (lookup_req_in_port),
    .lookup_req_tag      (lookup_req_tag),
    .lookup_credit_return(lookup_credit_return),
    .cfg_port_weight     (cfg_port_weight),
    .cfg_merge_share     (cfg_merge_share),
    .merge_fe_want       (merge_fe_want),
    .fe_merge_grant      (fe_merge_grant),
    .slot_valid          (fe_slot_s1.valid),
    .slot_token          (fe_slot_s1.token),
    .fe_slot_s1          (fe_slot_s1),
    .fe_regs_accept      (fe_regs_accept),
    .run_q               (run_q),
    .req_in_valid_q      (req_in_valid_q),
    .port_count_q        (port_count_q),
    .queue_push_ready    (queue_push_ready),
    .port_eligible       (port_eligible),
    .arb_grant_onehot    (arb_grant_onehot),
    .queue_count         (queue_count),
    .credit_q            (credit_q)
);
