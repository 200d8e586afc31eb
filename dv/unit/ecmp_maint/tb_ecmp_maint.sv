// =============================================================================
// tb_ecmp_maint.sv : ECMP maintenance engine unit testbench
// =============================================================================

module tb;
  import chn_ecmp_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam longint unsigned WATCHDOG     = 20_000_000;
  localparam int unsigned     IDLE_TIMEOUT = 200_000;
  localparam int unsigned     INIT_BOUND   = 1200;
  localparam int unsigned     DRAIN        = ECMP_LATENCY + 4;
  localparam int unsigned     RSP_DELAY    = MAINT_RSP_DELAY;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [MEMBER_W-1:0]                  cfg_group_base;
  logic                                 cmd_tvalid;
  logic                                 cmd_tready;
  logic [ECMP_CMD_W-1:0]                cmd_tdata;
  logic                                 cmd_tlast;
  logic                                 sts_tvalid;
  logic                                 sts_tready;
  logic [ECMP_STS_W-1:0]                sts_tdata;
  logic                                 sts_tlast;
  logic                                 maint_fe_want;
  logic                                 fe_maint_grant;
  maint_req_t                           maint_fe_req;
  logic                                 pipe_maint_rsp_valid;
  logic [GROUP_WORD_W-1:0]              pipe_maint_rsp_data;
  logic                                 maint_init_done;
  logic                                 maint_regs_busy;
  logic                                 maint_regs_sts_valid;
  ecmp_status_e                         maint_regs_sts_code;
  logic                                 maint_regs_rewrite;
  logic [UNIT_COUNT_W+UNIT_SHIFT-1:0]   maint_regs_free_buckets;
  logic [GROUP_W:0]                     maint_regs_groups;

  chn_ecmp_maint u_dut (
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
  // Bookkeeping
  // ===========================================================================

  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    failed++;
    $error("[%0d] %s", cycle, message);
  endfunction

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  `include "tb_ecmp_maint_ref.svh"
  `include "tb_ecmp_maint_pipe.svh"
  `include "tb_ecmp_maint_check.svh"
  `include "tb_ecmp_maint_drive.svh"
  `include "tb_ecmp_maint_cases.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    share_n           = DEFAULT_MAINT_SHARE;
    idle_percent      = 50;
    sts_ready_percent = 100;
    sts_hold          = 1'b0;
    gap_percent       = 0;
    cfg_group_base    = DEFAULT_GROUP_BASE;
    cmd_tvalid        = 1'b0;
    cmd_tdata         = '0;
    cmd_tlast         = 1'b0;
    next_seq          = 16'h100;
    ram_fill_random();
    ref_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    run_cases();

    wait_idle();
    repeat (DRAIN + 4) @(posedge clk);
    if (frame_q.size() != 0) fail($sformatf("%0d commands never answered", frame_q.size()));
    print_figures();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
