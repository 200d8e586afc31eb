// =============================================================================
// tb_ecmp_maint_pipe.svh : table RAMs, slot grants and read returns
// =============================================================================

  // ===========================================================================
  // Table RAMs
  // ===========================================================================

  // Neither RAM is reset, so both start and stay with whatever they held
  logic [GROUP_WORD_W-1:0]  ram_group  [GROUPS];
  logic [BUCKET_WORD_W-1:0] ram_bucket [BUCKETS];

  function automatic void ram_fill_random();
    for (int g = 0; g < GROUPS; g++) begin
      ram_group[g] = GROUP_WORD_W'(random_stim());
    end
    for (int b = 0; b < BUCKETS; b++) begin
      ram_bucket[b] = BUCKET_WORD_W'(random_stim());
    end
  endfunction

  // ===========================================================================
  // Slot grants
  // ===========================================================================

  // An earned slot after share_n cycles of want, and any idle slot. While
  // initialization runs no lookup can be accepted, so every slot is idle.
  int unsigned share_n;
  int unsigned idle_percent;
  int unsigned earn_count;
  bit          idle_slot;

  always @(posedge clk) idle_slot <= (random_next(STREAM_SLOT) % 100) < idle_percent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earn_count <= 0;
    end else if (fe_maint_grant) begin
      earn_count <= 0;
    end else if (maint_fe_want && (earn_count < share_n)) begin
      earn_count <= earn_count + 1;
    end
  end

  assign fe_maint_grant = rst_n && maint_fe_want &&
                          ((earn_count + 1 >= share_n) || idle_slot || !maint_init_done);

  // ===========================================================================
  // Accesses and read returns
  // ===========================================================================

  typedef struct {
    maint_op_e               op;
    int unsigned             addr;
    logic [GROUP_WORD_W-1:0] wdata;
    longint unsigned         cycle;
  } access_t;

  access_t                 access_q [$];
  logic [GROUP_WORD_W-1:0] rsp_line [RSP_DELAY];
  logic [RSP_DELAY-1:0]    rsp_line_valid;

  assign pipe_maint_rsp_valid = rsp_line_valid[RSP_DELAY-1];
  assign pipe_maint_rsp_data  = rsp_line[RSP_DELAY-1];

  // A write is seen by every later grant, as the pipeline's RAM stage gives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_line_valid <= '0;
    end else begin
      for (int stage = RSP_DELAY - 1; stage > 0; stage--) begin
        rsp_line[stage]       <= rsp_line[stage-1];
        rsp_line_valid[stage] <= rsp_line_valid[stage-1];
      end
      rsp_line_valid[0] <= 1'b0;
      rsp_line[0]       <= GROUP_WORD_W'(random_next(STREAM_FILL));
      if (fe_maint_grant) begin
        access_q.push_back('{op: maint_fe_req.op, addr: maint_fe_req.addr, wdata: maint_fe_req.wdata, cycle: cycle});
        case (maint_fe_req.op)
          MAINT_GROUP_READ: begin
            rsp_line_valid[0] <= 1'b1;
            rsp_line[0]       <= ram_group[maint_fe_req.addr[GROUP_W-1:0]];
          end
          MAINT_BUCKET_READ: begin
            rsp_line_valid[0] <= 1'b1;
            rsp_line[0]       <= {{(GROUP_WORD_W - BUCKET_WORD_W) {1'b0}}, ram_bucket[maint_fe_req.addr]};
          end
          MAINT_GROUP_WRITE: ram_group[maint_fe_req.addr[GROUP_W-1:0]] <= maint_fe_req.wdata;
          default: ram_bucket[maint_fe_req.addr] <= maint_fe_req.wdata[BUCKET_WORD_W-1:0];
        endcase
        if (((maint_fe_req.op == MAINT_GROUP_READ) || (maint_fe_req.op == MAINT_GROUP_WRITE)) &&
            (maint_fe_req.addr >= GROUPS)) begin
          fail($sformatf("group access at address %0d, past the group table", maint_fe_req.addr));
        end
      end
    end
  end

  // ===========================================================================
  // Request handshake
  // ===========================================================================

  logic       want_held;
  maint_req_t req_held;

  always @(posedge clk) begin
    if (rst_n && want_held && !maint_fe_want) begin
      fail("maint_fe_want fell before its access was granted");
    end
    if (rst_n && want_held && maint_fe_want && (maint_fe_req !== req_held)) begin
      fail("maint_fe_req changed while it waited for its slot");
    end
    if (rst_n && ($isunknown(maint_fe_want) || (maint_fe_want && $isunknown(maint_fe_req)))) begin
      fail("unknown value on the engine's slot request");
    end
    want_held <= rst_n && maint_fe_want && !fe_maint_grant;
    req_held  <= maint_fe_req;
  end
