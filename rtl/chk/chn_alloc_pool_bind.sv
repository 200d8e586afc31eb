// =============================================================================
// chn_alloc_pool_bind.sv : binds the pool link checker
// =============================================================================

bind chn_alloc_pool chn_alloc_pool_chk u_pool_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .prev_used     ((state_q == ST_FREE_DATA) && buddy_joins && !buddy_is_head_q),
    .prev_unwritten(u_prev_ram.rsp_unwritten)
);
