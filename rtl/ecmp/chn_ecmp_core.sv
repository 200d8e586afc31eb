// =============================================================================
// chn_ecmp_core.sv : resolver core behind the reset synchronizer
// =============================================================================

module chn_ecmp_core
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned CREDITS = ECMP_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic [ECMP_PORTS-1:0]                 lookup_req_valid,
    output logic [ECMP_PORTS-1:0]                 lookup_req_ready,
    input  logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_req_nh,
    input  logic [ECMP_PORTS-1:0][    HASH_W-1:0] lookup_req_hash,
    input  logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_req_tag,

    // Lookup results and credits
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_valid,
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_resolved,
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_group,
    output logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_rsp_nh,
    output logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_rsp_tag,
    input  logic [ECMP_PORTS-1:0]                 lookup_credit_return,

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

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Configuration
  logic         [               MEMBER_W-1:0]                    cfg_group_base;
  logic         [           ECMP_SHARE_W-1:0]                    cfg_maint_share;
  logic         [             ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] cfg_port_weight;

  // Slots and engine accesses
  ecmp_slot_t                                                    fe_pipe_slot_s1;
  logic                                                          maint_fe_want;
  logic                                                          fe_maint_grant;
  maint_req_t                                                    maint_fe_req;
  logic                                                          pipe_maint_rsp_valid;
  logic         [           GROUP_WORD_W-1:0]                    pipe_maint_rsp_data;
  logic                                                          maint_init_done;

  // Counter events and status
  logic         [             ECMP_PORTS-1:0]                    fe_regs_accept;
  logic                                                          pipe_regs_resolved;
  logic                                                          pipe_regs_unresolved;
  logic                                                          maint_regs_busy;
  logic                                                          maint_regs_sts_valid;
  ecmp_status_e                                                  maint_regs_sts_code;
  logic                                                          maint_regs_rewrite;
  logic         [UNIT_COUNT_W+UNIT_SHIFT-1:0]                    maint_regs_free_buckets;
  logic         [                  GROUP_W:0]                    maint_regs_groups;

  // ===========================================================================
  // Front end
  // ===========================================================================

  chn_ecmp_fe #(
      .CREDITS(CREDITS)
  ) u_fe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (maint_init_done),
      .cfg_port_weight     (cfg_port_weight),
      .cfg_maint_share     (cfg_maint_share),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_nh       (lookup_req_nh),
      .lookup_req_hash     (lookup_req_hash),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_credit_return(lookup_credit_return),
      .maint_fe_want       (maint_fe_want),
      .fe_maint_grant      (fe_maint_grant),
      .fe_pipe_slot_s1     (fe_pipe_slot_s1),
      .fe_regs_accept      (fe_regs_accept)
  );

  // ===========================================================================
  // Resolve pipeline
  // ===========================================================================

  chn_ecmp_pipe u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_group_base      (cfg_group_base),
      .fe_pipe_slot_s1     (fe_pipe_slot_s1),
      .fe_maint_grant      (fe_maint_grant),
      .maint_fe_req        (maint_fe_req),
      .pipe_maint_rsp_valid(pipe_maint_rsp_valid),
      .pipe_maint_rsp_data (pipe_maint_rsp_data),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_resolved (lookup_rsp_resolved),
      .lookup_rsp_group    (lookup_rsp_group),
      .lookup_rsp_nh       (lookup_rsp_nh),
      .lookup_rsp_tag      (lookup_rsp_tag),
      .pipe_regs_resolved  (pipe_regs_resolved),
      .pipe_regs_unresolved(pipe_regs_unresolved)
  );

  // ===========================================================================
  // Commands, maintenance engine and regions
  // ===========================================================================

  chn_ecmp_maint u_maint (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_group_base         (cfg_group_base),
      .cmd_tvalid             (cmd_tvalid),
      .cmd_tready             (cmd_tready),
      .cmd_tdata              (cmd_tdata),
      .cmd_tlast              (cmd_tlast),
      .sts_tvalid             (sts_tvalid),
      .sts_tready             (sts_tready),
      .sts_tdata              (sts_tdata),
      .sts_tlast              (sts_tlast),
      .maint_fe_want          (maint_fe_want),
      .fe_maint_grant         (fe_maint_grant),
      .maint_fe_req           (maint_fe_req),
      .pipe_maint_rsp_valid   (pipe_maint_rsp_valid),
      .pipe_maint_rsp_data    (pipe_maint_rsp_data),
      .maint_init_done        (maint_init_done),
      .maint_regs_busy        (maint_regs_busy),
      .maint_regs_sts_valid   (maint_regs_sts_valid),
      .maint_regs_sts_code    (maint_regs_sts_code),
      .maint_regs_rewrite     (maint_regs_rewrite),
      .maint_regs_free_buckets(maint_regs_free_buckets),
      .maint_regs_groups      (maint_regs_groups)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  chn_ecmp_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .cfg_group_base         (cfg_group_base),
      .cfg_maint_share        (cfg_maint_share),
      .cfg_port_weight        (cfg_port_weight),
      .fe_regs_accept         (fe_regs_accept),
      .pipe_regs_resolved     (pipe_regs_resolved),
      .pipe_regs_unresolved   (pipe_regs_unresolved),
      .maint_init_done        (maint_init_done),
      .maint_regs_busy        (maint_regs_busy),
      .maint_regs_sts_valid   (maint_regs_sts_valid),
      .maint_regs_sts_code    (maint_regs_sts_code),
      .maint_regs_rewrite     (maint_regs_rewrite),
      .maint_regs_free_buckets(maint_regs_free_buckets),
      .maint_regs_groups      (maint_regs_groups)
  );

endmodule
