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
