// =============================================================================
// chn_lpm6_lookup_bind.sv : checker binds for the IPv6 lookup path
// =============================================================================

bind chn_lpm6_l1_stage chn_lpm6_l1_chk u_l1_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .slot_s1      (slot_s1),
    .level_out    (level_out),
    .merge_g1_req (merge_g1_req),
    .g1_merge_pop (g1_merge_pop),
    .g1_merge_rsp (g1_merge_rsp),
    .merge_lf1_req(merge_lf1_req),
    .lf1_merge_pop(lf1_merge_pop),
    .lf1_merge_rsp(lf1_merge_rsp)
);

bind chn_lpm6_chunk_stage chn_lpm6_chunk_chk #(
    .STAGE(STAGE)
) u_chunk_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .level_in       (level_in),
    .level_out      (level_out),
    .merge_chunk_req(merge_chunk_req),
    .chunk_merge_pop(chunk_merge_pop),
    .chunk_merge_rsp(chunk_merge_rsp),
    .merge_cover_req(merge_cover_req),
    .cover_merge_pop(cover_merge_pop),
    .cover_merge_rsp(cover_merge_rsp),
    .merge_leaf_req (merge_leaf_req),
    .leaf_merge_pop (leaf_merge_pop),
    .leaf_merge_rsp (leaf_merge_rsp),
    .leaf_walk      (walk_t6),
    .leaf_path_match(path_match_t6),
    .leaf_read      (leaf_t6)
);

bind chn_lpm6_resolve chn_lpm6_resolve_chk u_resolve_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .level_in        (level_in),
    .merge_def_req   (merge_def_req),
    .def_merge_pop   (def_merge_pop),
    .def_merge_rsp   (def_merge_rsp),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_hit  (lookup_rsp_hit),
    .lookup_rsp_tag  (lookup_rsp_tag),
    .resolve_regs_hit(resolve_regs_hit)
);

bind chn_lpm6_top chn_lpm6_top_chk #(
    .CREDITS(CREDITS)
) u_top_chk (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .init_done           (init_done),
    .lookup_req_ready    (lookup_req_ready),
    .lookup_rsp_valid    (lookup_rsp_valid),
    .lookup_rsp_tag      (lookup_rsp_tag),
    .lookup_credit_return(lookup_credit_return),
    .fe_regs_accept      (fe_regs_accept),
    .fe_slot_s1          (fe_slot_s1)
);
