// =============================================================================
// chn_ecmp_top.sv : ECMP group resolver top
// =============================================================================

module chn_ecmp_top
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned CREDITS = ECMP_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic [3:0]                 lookup_req_valid,
    output logic [3:0]                 lookup_req_ready,
    input  logic [3:0][  MEMBER_W-1:0] lookup_req_nh,
    input  logic [3:0][    HASH_W-1:0] lookup_req_hash,
    input  logic [3:0][ECMP_TAG_W-1:0] lookup_req_tag,

    // Lookup results and credits
    output logic [3:0]                 lookup_rsp_valid,
    output logic [3:0]                 lookup_rsp_resolved,
    output logic [3:0]                 lookup_rsp_group,
    output logic [3:0][  MEMBER_W-1:0] lookup_rsp_nh,
    output logic [3:0][ECMP_TAG_W-1:0] lookup_rsp_tag,
    input  logic [3:0]                 lookup_credit_return,

    // Group commands
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [ECMP_CMD_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,

    // Command status
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [ECMP_STS_W-1:0] sts_tdata,
    output logic                  sts_tlast,

    // Registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr
);

  logic rst_n_sync;

  chn_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  chn_ecmp_core #(
      .CREDITS(CREDITS)
  ) u_core (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_nh       (lookup_req_nh),
      .lookup_req_hash     (lookup_req_hash),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_resolved (lookup_rsp_resolved),
      .lookup_rsp_group    (lookup_rsp_group),
      .lookup_rsp_nh       (lookup_rsp_nh),
      .lookup_rsp_tag      (lookup_rsp_tag),
      .lookup_credit_return(lookup_credit_return),
      .cmd_tvalid          (cmd_tvalid),
      .cmd_tready          (cmd_tready),
      .cmd_tdata           (cmd_tdata),
      .cmd_tlast           (cmd_tlast),
      .sts_tvalid          (sts_tvalid),
      .sts_tready          (sts_tready),
      .sts_tdata           (sts_tdata),
      .sts_tlast           (sts_tlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr)
  );

endmodule
