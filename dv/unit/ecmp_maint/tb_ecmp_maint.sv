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

  // ===========================================================================
  // Random streams
  // ===========================================================================

  // Each process draws from a generator of its own, so the stimulus does not
  // depend on the simulator's random functions or on the order in which it
  // runs the processes of one edge. The run's seed comes from +seed=N.
  // The states are kept in an array because Verilator 5.052 took a lone
  // variable that one process updates through a function for a local of that
  // process, and dropped the seed written from the initial block.
  typedef enum int unsigned {
    STREAM_STIM,
    STREAM_READY,
    STREAM_SLOT,
    STREAM_FILL,
    STREAM_DRIVE,
    STREAMS
  } stream_e;

  int unsigned     run_seed;
  longint unsigned random_state[STREAMS];

  function automatic longint unsigned seeded(input int unsigned value, input stream_e stream);
    return ({32'(value), 32'(stream)} + 1) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  // xorshift64*
  function automatic int unsigned random_next(input stream_e stream);
    longint unsigned state;
    state                = random_state[stream];
    state                = state ^ (state >> 12);
    state                = state ^ (state << 25);
    state                = state ^ (state >> 27);
    random_state[stream] = state;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned random_stim();
    return random_next(STREAM_STIM);
  endfunction

  // Restarts the stimulus stream, so that a case draws the same numbers
  // whatever ran before it
  function automatic void reseed_stim(input int unsigned case_seed);
    random_state[STREAM_STIM] = seeded(run_seed * 65536 + case_seed, STREAM_STIM);
  endfunction

  function automatic logic [ECMP_CMD_W-1:0] random_beat(input stream_e stream);
    logic [ECMP_CMD_W-1:0] beat;
    for (int word = 0; word < ECMP_CMD_W / 32; word++) beat[32*word+:32] = random_next(stream);
    return beat;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      random_state[stream] = seeded(run_seed, stream_e'(stream));
    end
  end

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
  `include "tb_ecmp_maint_trace.svh"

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
    next_seq          = 16'h100;
    ram_fill_random();
    ref_reset();
    repeat (4) settle();
    rst_n <= 1'b1;
    wait_init();

    run_cases();

    wait_idle();
    repeat (DRAIN + 4) settle();
    if (frame_q.size() != 0) fail($sformatf("%0d commands never answered", frame_q.size()));
    print_figures();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
