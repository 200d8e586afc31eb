// =============================================================================
// chn_ecmp_maint_formal.sv : command order and region drain proof wrapper
// =============================================================================

module chn_ecmp_maint_formal
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned WARM_CYCLES = 1099
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_tvalid_in,
    input logic [  ECMP_CMD_W-1:0] cmd_tdata_in,
    input logic                    cmd_tlast_in,
    input logic                    sts_tready_in,
    input logic                    grant_in,
    input logic [GROUP_WORD_W-1:0] rsp_data_in
);

  localparam int unsigned DRAIN = ECMP_LATENCY + 4;
  localparam int unsigned SINCE_W = 6;
  localparam int unsigned WARM_W = $clog2(WARM_CYCLES + 1);
  localparam int unsigned PENDING_W = 5;

  // ===========================================================================
  // Warm-up
  // ===========================================================================

  // The proof starts from the state that simulation reaches after reset and
  // initialization. Until then the inputs are held at fixed values, because
  // the simulation that writes the start state has no values for them.
  logic [WARM_W-1:0] warm_q;
  logic              maint_init_done;
  logic              live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else if (warm_q != WARM_W'(WARM_CYCLES)) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  assign live = (warm_q == WARM_W'(WARM_CYCLES)) && maint_init_done;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                                       cmd_tvalid;
  logic                                       cmd_tready;
  logic         [             ECMP_CMD_W-1:0] cmd_tdata;
  logic                                       cmd_tlast;
  logic                                       sts_tvalid;
  logic                                       sts_tready;
  logic         [             ECMP_STS_W-1:0] sts_tdata;
  logic                                       sts_tlast;
  logic                                       maint_fe_want;
  logic                                       fe_maint_grant;
  maint_req_t                                 maint_fe_req;
  logic                                       pipe_maint_rsp_valid;
  logic         [           GROUP_WORD_W-1:0] pipe_maint_rsp_data;
  logic                                       maint_regs_busy;
  logic                                       maint_regs_sts_valid;
  ecmp_status_e                               maint_regs_sts_code;
  logic                                       maint_regs_rewrite;
  logic         [UNIT_COUNT_W+UNIT_SHIFT-1:0] maint_regs_free_buckets;
  logic         [                  GROUP_W:0] maint_regs_groups;

  assign cmd_tvalid     = live && cmd_tvalid_in;
  assign cmd_tdata      = live ? cmd_tdata_in : '0;
  assign cmd_tlast      = live && cmd_tlast_in;
  assign sts_tready     = live && sts_tready_in;
  assign fe_maint_grant = maint_fe_want && (live ? grant_in : 1'b1);

  chn_ecmp_maint u_maint (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_group_base         (DEFAULT_GROUP_BASE),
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
  // Pipeline
  // ===========================================================================

  // Read data returns MAINT_RSP_DELAY cycles after the grant. Its value is
  // free, so a group read may find any word, which covers every table state.
  logic [MAINT_RSP_DELAY-1:0] read_line_q;
  logic                       read_grant;

  assign read_grant = fe_maint_grant && ((maint_fe_req.op == MAINT_GROUP_READ) ||
                                         (maint_fe_req.op == MAINT_BUCKET_READ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line_q <= '0;
    end else begin
      read_line_q <= {read_line_q[MAINT_RSP_DELAY-2:0], read_grant};
    end
  end

  assign pipe_maint_rsp_valid = read_line_q[MAINT_RSP_DELAY-1];
  assign pipe_maint_rsp_data  = live ? rsp_data_in : '0;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                  cmd_held_q;
  logic [ECMP_CMD_W-1:0] cmd_data_q;
  logic                  cmd_last_q;

  always_ff @(posedge clk) begin
    cmd_held_q <= cmd_tvalid && !cmd_tready;
    cmd_data_q <= cmd_tdata;
    cmd_last_q <= cmd_tlast;
  end

  always_comb begin
    assume (rst_n);
    if (cmd_held_q) begin
      assume (cmd_tvalid_in);
      assume (cmd_tdata_in == cmd_data_q);
      assume (cmd_tlast_in == cmd_last_q);
    end
  end

  // ===========================================================================
  // Observers
  // ===========================================================================

  logic                               absent_write;
  logic                               bucket_write;
  logic [                SINCE_W-1:0] since_absent_q;
  logic                               absent_open_q;
  logic [UNIT_COUNT_W+UNIT_SHIFT-1:0] free_last_q;
  logic                               free_rise;
  logic                               free_fall;
  logic                               sts_held_q;
  logic [             ECMP_STS_W-1:0] sts_data_q;
  logic [              PENDING_W-1:0] pending_q;
  logic                               frame_start;
  logic                               in_frame_q;
  logic                               sts_transfer;

  assign absent_write = live && fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_WRITE) &&
                        !maint_fe_req.wdata[GROUP_WORD_W-1];
  assign bucket_write = live && fe_maint_grant && (maint_fe_req.op == MAINT_BUCKET_WRITE);
  assign free_rise = maint_regs_free_buckets > free_last_q;
  assign free_fall = maint_regs_free_buckets < free_last_q;
  assign frame_start = cmd_tvalid && cmd_tready && !in_frame_q;
  assign sts_transfer = sts_tvalid && sts_tready;

  // Cycles since the last group-absent write, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_absent_q <= '1;
      absent_open_q  <= 1'b0;
      free_last_q    <= UNIT_COUNT_W'(UNITS) << UNIT_SHIFT;
      sts_held_q     <= 1'b0;
      pending_q      <= '0;
      in_frame_q     <= 1'b0;
    end else begin
      if (absent_write) begin
        since_absent_q <= SINCE_W'(1);
      end else if (since_absent_q != '1) begin
        since_absent_q <= since_absent_q + 1'b1;
      end
      if (absent_write) begin
        absent_open_q <= 1'b1;
      end else if (free_rise) begin
        absent_open_q <= 1'b0;
      end
      free_last_q <= maint_regs_free_buckets;
      sts_held_q  <= sts_tvalid && !sts_tready;
      if (cmd_tvalid && cmd_tready) begin
        in_frame_q <= !cmd_tlast;
      end

      // A frame of several beats may be answered before its last beat
      if (pending_q != '1) begin
        pending_q <= pending_q + PENDING_W'(frame_start) - PENDING_W'(sts_transfer);
      end
    end
  end

  always_ff @(posedge clk) begin
    sts_data_q <= sts_tdata;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      // Region drain: nothing freed, handed out, written or answered within
      // DRAIN cycles of a group-absent write
      if (since_absent_q <= SINCE_W'(DRAIN)) begin
        assert (!free_rise);
        assert (!free_fall);
        assert (!bucket_write);
        assert (!sts_tvalid);
      end
      if (free_rise) begin
        assert (absent_open_q);
      end

      // One command at a time
      if (sts_tvalid) begin
        assert (!fe_maint_grant);
        assert (pending_q != '0);
      end
      if (sts_held_q) begin
        assert (sts_tvalid);
        assert (sts_tdata == sts_data_q);
      end
    end
  end

endmodule
