// =============================================================================
// chn_ecmp_maint.sv : group command unit, engine and allocator
// =============================================================================

module chn_ecmp_maint
  import chn_ecmp_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic         [               MEMBER_W-1:0] cfg_group_base,
    input  logic                                       cmd_tvalid,
    output logic                                       cmd_tready,
    input  logic         [             ECMP_CMD_W-1:0] cmd_tdata,
    input  logic                                       cmd_tlast,
    output logic                                       sts_tvalid,
    input  logic                                       sts_tready,
    output logic         [             ECMP_STS_W-1:0] sts_tdata,
    output logic                                       sts_tlast,
    output logic                                       maint_fe_want,
    input  logic                                       fe_maint_grant,
    output maint_req_t                                 maint_fe_req,
    input  logic                                       pipe_maint_rsp_valid,
    input  logic         [           GROUP_WORD_W-1:0] pipe_maint_rsp_data,
    output logic                                       maint_init_done,
    output logic                                       maint_regs_busy,
    output logic                                       maint_regs_sts_valid,
    output ecmp_status_e                               maint_regs_sts_code,
    output logic                                       maint_regs_rewrite,
    output logic         [UNIT_COUNT_W+UNIT_SHIFT-1:0] maint_regs_free_buckets,
    output logic         [                  GROUP_W:0] maint_regs_groups
);

  logic                            cmd_engine_valid;
  ecmp_cmd_t                       cmd_engine_cmd;
  logic                            engine_cmd_done;
  ecmp_status_e                    engine_cmd_code;
  logic                            engine_busy;

  logic                            engine_region_alloc_req;
  logic         [SIZE_CLASS_W-1:0] engine_region_alloc_class;
  logic                            region_engine_alloc_done;
  logic                            region_engine_alloc_ok;
  logic         [      UNIT_W-1:0] region_engine_alloc_base;
  logic                            engine_region_free_req;
  logic         [      UNIT_W-1:0] engine_region_free_base;
  logic         [SIZE_CLASS_W-1:0] engine_region_free_class;
  logic         [UNIT_COUNT_W-1:0] region_free_units;

  // ===========================================================================
  // Command unit
  // ===========================================================================

  chn_ecmp_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (maint_init_done),
      .cfg_group_base    (cfg_group_base),
      .cmd_tvalid        (cmd_tvalid),
      .cmd_tready        (cmd_tready),
      .cmd_tdata         (cmd_tdata),
      .cmd_tlast         (cmd_tlast),
      .sts_tvalid        (sts_tvalid),
      .sts_tready        (sts_tready),
      .sts_tdata         (sts_tdata),
      .sts_tlast         (sts_tlast),
      .cmd_engine_valid  (cmd_engine_valid),
      .cmd_engine_cmd    (cmd_engine_cmd),
      .engine_cmd_done   (engine_cmd_done),
      .engine_cmd_code   (engine_cmd_code),
      .cmd_regs_sts_valid(maint_regs_sts_valid),
      .cmd_regs_sts_code (maint_regs_sts_code)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  chn_ecmp_engine u_engine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_engine_valid         (cmd_engine_valid),
      .cmd_engine_cmd           (cmd_engine_cmd),
      .engine_cmd_done          (engine_cmd_done),
      .engine_cmd_code          (engine_cmd_code),
      .maint_fe_want            (maint_fe_want),
      .fe_maint_grant           (fe_maint_grant),
      .maint_fe_req             (maint_fe_req),
      .pipe_maint_rsp_valid     (pipe_maint_rsp_valid),
      .pipe_maint_rsp_data      (pipe_maint_rsp_data),
      .engine_region_alloc_req  (engine_region_alloc_req),
      .engine_region_alloc_class(engine_region_alloc_class),
      .region_engine_alloc_done (region_engine_alloc_done),
      .region_engine_alloc_ok   (region_engine_alloc_ok),
      .region_engine_alloc_base (region_engine_alloc_base),
      .engine_region_free_req   (engine_region_free_req),
      .engine_region_free_base  (engine_region_free_base),
      .engine_region_free_class (engine_region_free_class),
      .engine_init_done         (maint_init_done),
      .engine_busy              (engine_busy),
      .engine_rewrite           (maint_regs_rewrite),
      .engine_groups            (maint_regs_groups)
  );

  assign maint_regs_busy = engine_busy || sts_tvalid;

  // ===========================================================================
  // Region allocator
  // ===========================================================================

  chn_ecmp_region u_region (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_req  (engine_region_alloc_req),
      .alloc_class(engine_region_alloc_class),
      .alloc_done (region_engine_alloc_done),
      .alloc_ok   (region_engine_alloc_ok),
      .alloc_base (region_engine_alloc_base),
      .free_req   (engine_region_free_req),
      .free_base  (engine_region_free_base),
      .free_class (engine_region_free_class),
      .free_units (region_free_units)
  );

  assign maint_regs_free_buckets = {region_free_units, UNIT_SHIFT'(0)};

endmodule
