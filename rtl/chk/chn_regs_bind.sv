// =============================================================================
// chn_regs_bind.sv : binds the register file checker
// =============================================================================

bind chn_regs chn_regs_chk #(
    .RPF(RPF)
) u_regs_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .regs_nhport_req_valid(regs_nhport_req_valid),
    .regs_nhport_req_write(regs_nhport_req_write),
    .regs_nhport_req_addr (regs_nhport_req_addr),
    .regs_nhport_req_wdata(regs_nhport_req_wdata),
    .nhport_regs_rsp_valid(nhport_regs_rsp_valid)
);
