// =============================================================================
// chn_gate_bind.sv : unknown-value checker on the LPM netlist
// =============================================================================

// CHN_LPM6 binds the checker into the IPv6 engine in place of lpm4
`ifdef CHN_LPM6
`define CHN_GATE_BOUND chn_lpm6_top
`define CHN_GATE_LEN_W chn_lpm6_pkg::L6_LEN_W
`else
`define CHN_GATE_BOUND chn_lpm4_top
`define CHN_GATE_LEN_W chn_pkg::LEN_W
`endif

bind `CHN_GATE_BOUND chn_gate_x_chk #(
    .NUM_PORTS(4),
    .RSP_LEN_W(`CHN_GATE_LEN_W)
) u_gate_x_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lookup_req_ready(lookup_req_ready),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_hit  (lookup_rsp_hit),
    .lookup_rsp_nh   (lookup_rsp_nh),
    .lookup_rsp_len  (lookup_rsp_len),
    .lookup_rsp_tag  (lookup_rsp_tag),
    .cmd_tready      (cmd_tready),
    .sts_tvalid      (sts_tvalid),
    .sts_tdata       (sts_tdata),
    .sts_tlast       (sts_tlast),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_prdata      (apb_prdata),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr)
);
