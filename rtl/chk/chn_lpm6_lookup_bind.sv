// =============================================================================
// chn_lpm6_lookup_bind.sv : checker binds for the IPv6 lookup path
// =============================================================================

// The shared stages take the IPv6 types here. Each type is also imported by
// name, because slang looks up every type a bind passes in the bind's scope.
import chn_lpm6_pkg::l6_slot_t;
import chn_lpm6_pkg::l6_level_t;
import chn_lpm6_pkg::l6_leaf_t;
import chn_lpm6_pkg::l6_ram_req_t;
import chn_lpm6_pkg::l6_ram_rsp_t;

bind chn_l1_stage chn_l1_chk #(
    .STAGE_W  (chn_lpm6_pkg::L6_STAGE_W),
    .slot_t   (chn_lpm6_pkg::l6_slot_t),
    .level_t  (chn_lpm6_pkg::l6_level_t),
    .ram_req_t(chn_lpm6_pkg::l6_ram_req_t),
    .ram_rsp_t(chn_lpm6_pkg::l6_ram_rsp_t)
) u_l1_chk (.*);

bind chn_chunk_stage chn_chunk_chk #(
    .LEVEL     (LEVEL),
    .LAST_LEVEL(LAST_LEVEL),
    .STAGE_W   (STAGE_W),
    .slot_t    (chn_lpm6_pkg::l6_slot_t),
    .level_t   (chn_lpm6_pkg::l6_level_t),
    .leaf_t    (chn_lpm6_pkg::l6_leaf_t),
    .ram_req_t (chn_lpm6_pkg::l6_ram_req_t),
    .ram_rsp_t (chn_lpm6_pkg::l6_ram_rsp_t)
) u_chunk_chk (.*);

bind chn_resolve chn_resolve_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RPF      (RPF),
    .slot_t   (chn_lpm6_pkg::l6_slot_t),
    .level_t  (chn_lpm6_pkg::l6_level_t),
    .ram_req_t(chn_lpm6_pkg::l6_ram_req_t),
    .ram_rsp_t(chn_lpm6_pkg::l6_ram_rsp_t)
) u_resolve_chk (.*);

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
