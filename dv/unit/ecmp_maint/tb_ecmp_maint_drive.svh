// =============================================================================
// tb_ecmp_maint_drive.svh : command stream driver and status backpressure
// =============================================================================

  // ===========================================================================
  // Status backpressure
  // ===========================================================================

  int unsigned sts_ready_percent;
  bit          sts_hold;

  always @(posedge clk) sts_tready <= !sts_hold && (($urandom % 100) < sts_ready_percent);

  // ===========================================================================
  // Command beats
  // ===========================================================================

  logic [15:0] next_seq;
  int unsigned gap_percent;

  function automatic logic [ECMP_CMD_W-1:0] beat_of(input int opcode, input int group, input int buckets = 0,
                                                    input int member = 0, input int new_member = 0);
    logic [ECMP_CMD_W-1:0] beat;
    beat          = '0;
    beat[3:0]     = opcode;
    beat[31:16]   = next_seq;
    beat[47:32]   = group;
    beat[63:48]   = buckets;
    beat[77:64]   = member;
    beat[93:80]   = new_member;
    next_seq++;
    return beat;
  endfunction

  // Sends one frame, with random data in the beats after the first
  task automatic send_frame(input logic [ECMP_CMD_W-1:0] beat, input int beats = 1);
    for (int i = 0; i < beats; i++) begin
      while (($urandom % 100) < gap_percent) @(posedge clk);
      cmd_tvalid <= 1'b1;
      cmd_tdata  <= (i == 0) ? beat : {$urandom, $urandom, $urandom, $urandom};
      cmd_tlast  <= (i == beats - 1);
      do @(posedge clk); while (!(rst_n && cmd_tready));
      cmd_tvalid <= 1'b0;
      cmd_tdata  <= {$urandom, $urandom, $urandom, $urandom};
      cmd_tlast  <= 1'b0;
    end
  endtask

  task automatic send(input int opcode, input int group, input int buckets = 0, input int member = 0,
                      input int new_member = 0);
    send_frame(beat_of(opcode, group, buckets, member, new_member));
  endtask

  task automatic wait_idle();
    longint unsigned start;
    start = cycle;
    @(posedge clk);
    while ((frame_q.size() != 0) || (status_q.size() != 0) || frame_opened) begin
      if (cycle - start > IDLE_TIMEOUT) begin
        fail($sformatf("%0d commands unanswered after %0d cycles", frame_q.size(), IDLE_TIMEOUT));
        return;
      end
      @(posedge clk);
    end
    @(negedge clk);
  endtask

  // Sends one command to an idle engine and waits for its status
  task automatic run(input int opcode, input int group, input int buckets = 0, input int member = 0,
                     input int new_member = 0);
    send(opcode, group, buckets, member, new_member);
    wait_idle();
  endtask

  task automatic run_measured(input string name, input int opcode, input int group, input int buckets = 0,
                              input int member = 0, input int new_member = 0);
    wait_idle();
    measure_next = 1'b1;
    measure_name = name;
    run(opcode, group, buckets, member, new_member);
  endtask

  // Holds reset for a few cycles and waits for initialization again
  task automatic reset_engine(input int cycles = 3);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    ref_reset();
    rst_n <= 1'b1;
    wait_init();
  endtask

  // ===========================================================================
  // Reference queries for stimulus
  // ===========================================================================

  function automatic int members_of(input int g, output logic [MEMBER_W-1:0] members[$]);
    members = {};
    if (!ref_group[g].active) return 0;
    count_pass(g);
    for (int i = 0; i < work_size; i++) members.push_back(work_member[i]);
    return work_size;
  endfunction

  // A next hop outside the group range at the default GROUP_BASE
  function automatic int member_nh(input int index);
    return 16'h0100 + index * 37;
  endfunction
