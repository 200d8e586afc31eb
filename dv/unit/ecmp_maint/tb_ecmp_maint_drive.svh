// =============================================================================
// tb_ecmp_maint_drive.svh : command stream driver and status backpressure
// =============================================================================

  // ===========================================================================
  // Status backpressure
  // ===========================================================================

  int unsigned sts_ready_percent;
  bit          sts_hold;

  always @(posedge clk) sts_tready <= !sts_hold && ((random_next(STREAM_READY) % 100) < sts_ready_percent);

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

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  // This process alone drives the command stream, with one assignment to each
  // signal an edge. A task that lowered cmd_tvalid after a transfer and raised
  // it for the next beat in the same time step lost that beat on Verilator
  // 5.052, which keeps the first of two nonblocking assignments to one
  // variable from a process that waits on events.
  typedef struct packed {
    logic [ECMP_CMD_W-1:0] data;
    logic                  last;
  } cmd_beat_t;

  cmd_beat_t beat_q[$];

  initial begin
    cmd_tvalid = 1'b0;
    cmd_tdata  = '0;
    cmd_tlast  = 1'b0;
  end

  // A beat offered is held, through reset too, until it is taken
  always @(posedge clk) begin
    if (rst_n && cmd_tvalid && cmd_tready) beat_q.delete(0);
    if (!cmd_tvalid || (rst_n && cmd_tready)) begin
      if ((beat_q.size() != 0) && ((random_next(STREAM_DRIVE) % 100) >= gap_percent)) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= beat_q[0].data;
        cmd_tlast  <= beat_q[0].last;
      end else begin
        cmd_tvalid <= 1'b0;
        cmd_tdata  <= random_beat(STREAM_DRIVE);
        cmd_tlast  <= 1'b0;
      end
    end
  end

  // Queues one frame, with random data in the beats after the first
  task automatic send_frame(input logic [ECMP_CMD_W-1:0] beat, input int beats = 1);
    for (int i = 0; i < beats; i++) begin
      if (i == 0) beat_q.push_back('{data: beat, last: beats == 1});
      else beat_q.push_back('{data: random_beat(STREAM_STIM), last: i == beats - 1});
    end
  endtask

  task automatic wait_sent();
    while (beat_q.size() != 0) settle();
  endtask

  task automatic send(input int opcode, input int group, input int buckets = 0, input int member = 0,
                      input int new_member = 0);
    send_frame(beat_of(opcode, group, buckets, member, new_member));
  endtask

  task automatic wait_idle();
    longint unsigned start;
    start = cycle;
    do begin
      settle();
      if (cycle - start > IDLE_TIMEOUT) begin
        fail($sformatf("%0d commands unanswered and %0d beats unsent after %0d cycles", frame_q.size(), beat_q.size(),
                       IDLE_TIMEOUT));
        return;
      end
    end while ((beat_q.size() != 0) || (frame_q.size() != 0) || (status_q.size() != 0) || frame_opened);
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
    repeat (cycles) settle();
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
