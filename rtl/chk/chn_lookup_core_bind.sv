// =============================================================================
// chn_lookup_core_bind.sv : end-to-end lookup checker bind in the core
// =============================================================================

bind chn_lpm_core chn_lookup_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RPF      (RPF)
) u_lookup_chk (
    .clk             (clk),
    .rst_n           (rst_n_sync),
    .init_done       (init_done),
    .slot_s1         (fe_slot_s1),
    .merge_ram_req   (merge_ram_req),
    .ram_merge_pop   (ram_merge_pop),
    .ram_merge_rsp   (ram_merge_rsp),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_tag  (lookup_rsp_tag)
);
