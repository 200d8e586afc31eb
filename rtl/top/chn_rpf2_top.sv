// =============================================================================
// chn_rpf2_top.sv : two-port lookup build with unicast RPF
// =============================================================================

module chn_rpf2_top
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned CREDITS   = chn_pkg::DEFAULT_CREDITS,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384
) (
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic [1:0]                lookup_req_valid,
    output logic [1:0]                lookup_req_ready,
    input  logic [1:0][    VRF_W-1:0] lookup_req_vrf,
    input  logic [1:0][   ADDR_W-1:0] lookup_req_addr,
    input  logic [1:0][   ADDR_W-1:0] lookup_req_src,
    input  logic [1:0][IN_PORT_W-1:0] lookup_req_in_port,
    input  logic [1:0][    TAG_W-1:0] lookup_req_tag,

    // Lookup results and credits
    output logic [1:0]            lookup_rsp_valid,
    output logic [1:0]            lookup_rsp_hit,
    output logic [1:0][ NH_W-1:0] lookup_rsp_nh,
    output logic [1:0][LEN_W-1:0] lookup_rsp_len,
    output logic [1:0][TAG_W-1:0] lookup_rsp_tag,
    output logic [1:0]            lookup_rsp_rpf_pass,
    input  logic [1:0]            lookup_credit_return,

    // Route commands
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,

    // Command status
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [STS_DATA_W-1:0] sts_tdata,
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

  localparam int unsigned NUM_PORTS = 2;

  chn_lpm_core #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (1'b1),
      .NUM_VRF  (NUM_VRF),
      .CREDITS  (CREDITS),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) u_core (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_src      (lookup_req_src),
      .lookup_req_in_port  (lookup_req_in_port),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_hit      (lookup_rsp_hit),
      .lookup_rsp_nh       (lookup_rsp_nh),
      .lookup_rsp_len      (lookup_rsp_len),
      .lookup_rsp_tag      (lookup_rsp_tag),
      .lookup_rsp_rpf_pass (lookup_rsp_rpf_pass),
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
