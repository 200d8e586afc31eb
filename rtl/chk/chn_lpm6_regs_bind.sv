// =============================================================================
// chn_lpm6_regs_bind.sv : binds the register checker to the IPv6 engine
// =============================================================================

// The IPv6 engine has no next-hop-to-port table, so those requests are tied off
bind chn_lpm6_regs chn_regs_chk #(
    .RPF (1'b0),
    .IPV6(1'b1)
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
    .regs_nhport_req_valid(1'b0),
    .regs_nhport_req_write(1'b0),
    .regs_nhport_req_addr ('0),
    .regs_nhport_req_wdata('0),
    .nhport_regs_rsp_valid(1'b0)
);
