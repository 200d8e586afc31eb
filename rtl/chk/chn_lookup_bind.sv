// =============================================================================
// chn_lookup_bind.sv : checker binds for the lookup stages
// =============================================================================

// Every checker port is named as the unit's signal it watches
bind chn_l1_stage chn_l1_chk u_l1_chk (.*);

bind chn_chunk_stage chn_chunk_chk #(
    .LEVEL     (LEVEL),
    .LAST_LEVEL(LAST_LEVEL)
) u_chunk_chk (.*);

bind chn_resolve chn_resolve_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RPF      (RPF)
) u_resolve_chk (.*);
