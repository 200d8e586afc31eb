// =============================================================================
// chn_ecmp_regs_bind.sv : binds the resolver register file checker
// =============================================================================

bind chn_ecmp_regs chn_ecmp_regs_chk #(
    .COUNTERS(COUNTERS)
) u_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .cfg_group_base (cfg_group_base),
    .cfg_maint_share(cfg_maint_share),
    .cfg_port_weight(cfg_port_weight),
    .counter_event  (counter_event),
    .counter_clear  (counter_clear),
    .counter_value  (counter_value)
);
