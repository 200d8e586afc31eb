// =============================================================================
// chn_lookup_bind.sv : checker binds for the lookup stages
// =============================================================================

bind chn_l1_stage chn_l1_chk u_l1_chk (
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

bind chn_chunk_stage chn_chunk_chk #(
    .LEVEL(LEVEL)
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
    .leaf_read      (leaf_t6)
);

bind chn_resolve chn_resolve_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RPF      (RPF)
) u_resolve_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .level_in             (level_in),
    .merge_def_req        (merge_def_req),
    .def_merge_pop        (def_merge_pop),
    .def_merge_rsp        (def_merge_rsp),
    .regs_nhport_req_valid(regs_nhport_req_valid),
    .regs_nhport_req_write(regs_nhport_req_write),
    .regs_nhport_req_addr (regs_nhport_req_addr),
    .regs_nhport_req_wdata(regs_nhport_req_wdata),
    .nhport_regs_rsp_valid(nhport_regs_rsp_valid),
    .lookup_rsp_valid     (lookup_rsp_valid),
    .lookup_rsp_hit       (lookup_rsp_hit),
    .lookup_rsp_tag       (lookup_rsp_tag),
    .lookup_rsp_rpf_pass  (lookup_rsp_rpf_pass),
    .resolve_regs_hit     (resolve_regs_hit),
    .resolve_regs_rpf_fail(resolve_regs_rpf_fail)
);
