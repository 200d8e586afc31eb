// =============================================================================
// chn_lpm6_update_bind.sv : checker binding for the IPv6 update path
// =============================================================================

bind chn_lpm6_delta_buf chn_lpm6_delta_chk #(
    .NUM_VRF(NUM_VRF)
) u_delta_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .entry_state_q         (entry_state_q),
    .entry_twin_q          (entry_twin_q),
    .entry_shared_q        (entry_shared_q),
    .entry_route_q         (entry_route_q),
    .dec_vrf               (dec_cmd_q.vrf),
    .dec_del               (dec_cmd_q.del),
    .dec_shared_q          (dec_shared_q),
    .dec_open_q            (dec_open_q),
    .lock_valid_q          (lock_valid_q),
    .lock_new_q            (lock_new_q),
    .alloc_q               (alloc_q),
    .retire_q              (retire_q),
    .retire_idx_q          (retire_idx_q),
    .lock_idx_q            (lock_idx_q),
    .vrf_reserved_q        (vrf_reserved_q),
    .shared_used_q         (shared_used_q),
    .total_used_q          (total_used_q),
    .upd_delta_dec_valid   (upd_delta_dec_valid),
    .delta_upd_dec_done    (delta_upd_dec_done),
    .delta_upd_dec_ok      (delta_upd_dec_ok),
    .upd_delta_commit      (upd_delta_commit),
    .upd_delta_cancel      (upd_delta_cancel),
    .delta_merge_valid     (delta_merge_valid),
    .delta_merge_idx       (delta_merge_idx),
    .delta_merge_route     (delta_merge_route),
    .merge_delta_take      (merge_delta_take),
    .merge_delta_retire    (merge_delta_retire),
    .merge_delta_retire_idx(merge_delta_retire_idx),
    .merge_delta_long_held (merge_delta_long_held),
    .round_open_q          (u_offer.round_open_q),
    .round_snapshot_q      (u_offer.round_snapshot_q)
);

bind chn_lpm6_upd_proc chn_lpm6_update_chk #(
    .NUM_VRF  (NUM_VRF),
    .IMM_DEPTH(IMM_DEPTH)
) u_update_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .cmd_tvalid            (cmd_tvalid),
    .cmd_tready            (cmd_tready),
    .sts_tvalid            (sts_tvalid),
    .sts_tready            (sts_tready),
    .sts_tdata             (sts_tdata),
    .sts_tlast             (sts_tlast),
    .upd_delta_dec_valid   (upd_delta_dec_valid),
    .delta_upd_dec_done    (delta_upd_dec_done),
    .delta_upd_dec_ok      (delta_upd_dec_ok),
    .delta_upd_dec_charge  (delta_upd_dec_charge),
    .upd_delta_commit      (upd_delta_commit),
    .upd_delta_cancel      (upd_delta_cancel),
    .upd_alloc_charge_valid(upd_alloc_charge_valid),
    .alloc_upd_charge_done (alloc_upd_charge_done),
    .out_dec_ok_q          (out_dec_ok_q),
    .queue_push            (queue_push),
    .queue_room            (queue_room),
    .imm_push              (imm_push),
    .imm_pop               (imm_pop),
    .imm_count             (imm_count)
);
