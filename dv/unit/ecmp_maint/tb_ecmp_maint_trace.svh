// =============================================================================
// tb_ecmp_maint_trace.svh : per-cycle trace of handshakes and accesses
// =============================================================================

  // One line a cycle to the file named by +trace=FILE, sampled at the falling
  // edge so that every simulator prints the settled values of the cycle
  int    trace_file;
  string trace_name;

  initial begin
    trace_file = 0;
    if ($value$plusargs("trace=%s", trace_name)) trace_file = $fopen(trace_name, "w");
  end

  always @(negedge clk) begin
    if (trace_file != 0) begin
      $fdisplay(trace_file, "%0d r%b i%b cmd %b%b%b %h sts %b%b %h req %b%b %0d %h %h rsp %b %h eng %0d tok %0d fr %b q %0d sp %b free %0d grp %0d busy %b rw %b",
                cycle, rst_n, maint_init_done, cmd_tvalid, cmd_tready, cmd_tlast, cmd_tdata, sts_tvalid, sts_tready,
                sts_tdata, maint_fe_want, fe_maint_grant, maint_fe_req.op, maint_fe_req.addr, maint_fe_req.wdata,
                pipe_maint_rsp_valid, pipe_maint_rsp_data, u_dut.u_engine.state_q, u_dut.u_engine.tokens_q,
                u_dut.u_cmd.in_frame_q, u_dut.u_cmd.queue_count, u_dut.u_cmd.sts_pending_q, maint_regs_free_buckets,
                maint_regs_groups, maint_regs_busy, maint_regs_rewrite);
    end
  end
