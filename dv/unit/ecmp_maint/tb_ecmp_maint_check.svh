// =============================================================================
// tb_ecmp_maint_check.svh : stream monitors and per-command checks
// =============================================================================

  // ===========================================================================
  // Command frames
  // ===========================================================================

  frame_t          frame_q [$];
  bit              frame_opened;
  int unsigned     quiet_cycles;
  int unsigned     frames_accepted;
  int unsigned     statuses_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_opened <= 1'b0;
    end else if (cmd_tvalid && cmd_tready) begin
      if (!maint_init_done) fail("command accepted before initialization finished");
      if (outstanding() >= CMD_QUEUE_DEPTH) begin
        fail($sformatf("command accepted with %0d commands unanswered", outstanding()));
      end
      // A frame of several beats may be answered before its last beat, so it
      // is queued at its first
      if (!frame_opened) begin
        frame_q.push_back('{beat: cmd_tdata, beats: cmd_tlast ? 1 : 2, group_base: cfg_group_base,
                            transfer_cycle: cycle});
        frames_accepted++;
      end
      frame_opened <= !cmd_tlast;
    end

    // Counted after the frame is queued, so that a command taken at this
    // edge ends the quiet run on every simulator
    if (!rst_n || (frame_q.size() != 0) || frame_opened) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  function automatic int outstanding();
    return frame_q.size();
  endfunction

  // ===========================================================================
  // Status stream
  // ===========================================================================

  typedef struct {
    logic [ECMP_STS_W-1:0]              data;
    longint unsigned                    offered;
    longint unsigned                    transferred;
    logic [UNIT_COUNT_W+UNIT_SHIFT-1:0] free_buckets;
    logic [GROUP_W:0]                   groups;
  } status_t;

  status_t                            status_q [$];
  logic                               sts_waiting;
  logic [31:0]                        sts_held;
  longint unsigned                    sts_offered;
  logic [UNIT_COUNT_W+UNIT_SHIFT-1:0] sts_offer_free;
  logic [GROUP_W:0]                   sts_offer_groups;
  int unsigned                        rewrite_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      // The first edge of the run is the one that resets the engine
      sts_waiting <= 1'b0;
      if ((cycle != 0) && (sts_tvalid !== 1'b0)) fail("sts_tvalid high in reset");
      if ((cycle != 0) && (cmd_tready !== 1'b0)) fail("cmd_tready high in reset");
    end else begin
      if (!maint_init_done && cmd_tready) fail("cmd_tready high before initialization finished");
      if (!maint_init_done && sts_tvalid) fail("sts_tvalid high before initialization finished");
      if ($isunknown({sts_tvalid, cmd_tready, maint_init_done, maint_regs_sts_valid, maint_regs_rewrite})) begin
        fail("unknown value on a stream or register output");
      end
      if (sts_tvalid && !sts_tlast) fail("status beat without sts_tlast");
      if (sts_tvalid && (sts_tdata[31:19] != 0)) fail($sformatf("status reserved bits set: %h", sts_tdata));
      if (sts_waiting && !sts_tvalid) fail("sts_tvalid fell before the transfer");
      if (sts_waiting && sts_tvalid && (sts_tdata !== sts_held)) fail("sts_tdata changed before the transfer");
      // FREE_BUCKETS and GROUPS hold the command's effect once its status is offered
      if (sts_tvalid && !sts_waiting) begin
        sts_offered      = cycle;
        sts_offer_free   = maint_regs_free_buckets;
        sts_offer_groups = maint_regs_groups;
      end
      sts_waiting <= sts_tvalid && !sts_tready;
      sts_held    <= sts_tdata;
      if (maint_regs_sts_valid !== (sts_tvalid && sts_tready)) begin
        fail("maint_regs_sts_valid differs from the status transfer");
      end
      if (maint_regs_rewrite) begin
        rewrite_pulses++;
        if (!(fe_maint_grant && (maint_fe_req.op == MAINT_BUCKET_WRITE))) begin
          fail("maint_regs_rewrite without a bucket write granted");
        end
      end
      if (sts_tvalid && sts_tready) begin
        if (maint_regs_sts_code !== ecmp_status_e'(sts_tdata[18:16])) fail("maint_regs_sts_code differs from the status");
        status_q.push_back('{data: sts_tdata, offered: sts_offered, transferred: cycle,
                             free_buckets: sts_offer_free, groups: sts_offer_groups});
        statuses_seen++;
      end
    end
  end

  // Busy while a command executes, and never with nothing to execute
  always @(posedge clk) begin
    if (rst_n && maint_init_done && fe_maint_grant && !maint_regs_busy) begin
      fail("access granted with maint_regs_busy low");
    end
    if (rst_n && maint_regs_busy && (quiet_cycles > 2)) begin
      fail("maint_regs_busy high with no command to execute");
    end
    if (rst_n && sts_tvalid && !maint_regs_busy) begin
      fail("maint_regs_busy low while a status waits");
    end
  end

  // ===========================================================================
  // One command at a time and the drain
  // ===========================================================================

  logic                               absent_write;
  logic                               bucket_write;
  logic                               absent_open;
  logic                               free_rise;
  logic                               free_fall;
  logic [UNIT_COUNT_W+UNIT_SHIFT-1:0] free_last;

  assign absent_write = maint_init_done && fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_WRITE) &&
                        !maint_fe_req.wdata[GROUP_WORD_W-1];
  assign bucket_write = maint_init_done && fe_maint_grant && (maint_fe_req.op == MAINT_BUCKET_WRITE);
  assign free_rise    = maint_init_done && (maint_regs_free_buckets > free_last);
  assign free_fall    = maint_init_done && (maint_regs_free_buckets < free_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      absent_open <= 1'b0;
    end else if (absent_write) begin
      absent_open <= 1'b1;
    end else if (free_rise) begin
      absent_open <= 1'b0;
    end
  end

  always @(posedge clk) free_last <= maint_regs_free_buckets;

  // No access while a status waits, so the next command cannot start early
  assert property (@(posedge clk) disable iff (!rst_n) sts_tvalid |-> !fe_maint_grant)
  else fail("access granted while a status waits for its transfer");

  assert property (@(posedge clk) disable iff (!rst_n) sts_tvalid && !sts_tready |=> sts_tvalid && $stable(sts_tdata))
  else fail("second status offered before the first transferred");

  assert property (@(posedge clk) disable iff (!rst_n) sts_tvalid |-> frames_accepted != statuses_seen)
  else fail("status offered with no command unanswered");

  // Nothing freed, handed out, written or answered within DRAIN cycles of a
  // group-absent write, and no region freed without one
  assert property (@(posedge clk) disable iff (!rst_n)
                   absent_write |=> (!sts_tvalid && !free_rise && !free_fall && !bucket_write) [* DRAIN])
  else fail("region freed, taken or written, or DESTROY answered, inside the drain");

  assert property (@(posedge clk) disable iff (!rst_n) free_rise |-> absent_open)
  else fail("region freed without a group-absent write");

  // ===========================================================================
  // Region ownership
  // ===========================================================================

  // Regions held by active groups, from the group words written. A region
  // made active must be aligned and must not overlap one still held.
  logic        held_active [GROUPS];
  int unsigned held_base   [GROUPS];
  int unsigned held_units  [GROUPS];
  group_word_t written_word;
  logic        active_write;
  logic        take_overlap;
  logic        take_misaligned;

  assign written_word = group_word_t'(maint_fe_req.wdata);
  assign active_write = maint_init_done && fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_WRITE) &&
                        written_word.active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) held_active[g] <= 1'b0;
    end else if (fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_WRITE)) begin
      held_active[maint_fe_req.addr[GROUP_W-1:0]] <= written_word.active;
      held_base[maint_fe_req.addr[GROUP_W-1:0]]   <= written_word.base;
      held_units[maint_fe_req.addr[GROUP_W-1:0]]  <= 1 << written_word.size_class;
    end
  end

  // Judged at the falling edge, once the cycle's request has settled
  always @(negedge clk) begin
    int unsigned units;
    take_overlap    = 1'b0;
    take_misaligned = 1'b0;
    if (active_write) begin
      units           = 1 << written_word.size_class;
      take_misaligned = (written_word.base % units) != 0;
      for (int g = 0; g < GROUPS; g++) begin
        if ((g != maint_fe_req.addr[GROUP_W-1:0]) && held_active[g] && (written_word.base < held_base[g] + held_units[g]) &&
            (held_base[g] < written_word.base + units)) begin
          take_overlap = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) active_write |-> !take_overlap && !take_misaligned)
  else fail("group made active on a region that is misaligned or still held");

  // ===========================================================================
  // Initialization
  // ===========================================================================

  bit              init_written [GROUPS];
  longint unsigned reset_release;
  longint unsigned init_cycles_worst;

  task automatic wait_init();
    for (int g = 0; g < GROUPS; g++) init_written[g] = 1'b0;
    settle();
    reset_release = cycle;
    while (!maint_init_done) begin
      if (fe_maint_grant) begin
        if ((maint_fe_req.op == MAINT_GROUP_WRITE) && !maint_fe_req.wdata[GROUP_WORD_W-1]) begin
          init_written[maint_fe_req.addr[GROUP_W-1:0]] = 1'b1;
        end else begin
          fail($sformatf("initialization made access %s at %0d", maint_fe_req.op.name(), maint_fe_req.addr));
        end
      end
      if (cycle - reset_release > 4 * INIT_BOUND) break;
      settle();
    end
    if (cycle - reset_release > init_cycles_worst) init_cycles_worst = cycle - reset_release;
    if (cycle - reset_release > INIT_BOUND) begin
      fail($sformatf("initialization took %0d cycles", cycle - reset_release));
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (!init_written[g] || ram_group[g][GROUP_WORD_W-1]) begin
        fail($sformatf("group %0d not written absent by initialization", g));
        break;
      end
    end
    if ((maint_regs_free_buckets != BUCKETS) || (maint_regs_groups != 0)) begin
      fail($sformatf("after initialization %0d free buckets, %0d groups", maint_regs_free_buckets, maint_regs_groups));
    end
    access_q = {};
    passed++;
  endtask

  // ===========================================================================
  // Per-command checks
  // ===========================================================================

  typedef struct {
    string           name;
    longint unsigned cycles;
    longint unsigned bound;
  } figure_t;

  figure_t         figure_q [$];
  int unsigned     code_seen [16][ECMP_STATUS_CODES];
  int unsigned     freed_unit_until [UNITS];
  longint unsigned unit_free_cycle [UNITS];
  bit              measure_next;
  string           measure_name;
  bit              bucket_log_on;

  function automatic string opcode_name(input int opcode);
    case (opcode)
      ECMP_CREATE:  return "CREATE";
      ECMP_DESTROY: return "DESTROY";
      ECMP_ADD:     return "ADD";
      ECMP_REMOVE:  return "REMOVE";
      ECMP_REPLACE: return "REPLACE";
      default:      return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  function automatic string frame_name(input frame_t frame);
    return $sformatf("seq %h %s g%0d B%0d m%0d m'%0d (%0d beats)", frame.beat[31:16], opcode_name(frame.beat[3:0]),
                     frame.beat[47:32], frame.beat[63:48], frame.beat[77:64], frame.beat[93:80], frame.beats);
  endfunction

  function automatic bit group_word_matches(input int g);
    group_word_t word;
    word = group_word_t'(ram_group[g]);
    if (!ref_group[g].active) return !word.active;
    return word.active && (word.base == ref_group[g].base) && (word.size_class == ref_group[g].size_class) &&
           (word.members == ref_group[g].members);
  endfunction

  function automatic int bucket_mismatch(input int g);
    logic [14:0] seen;
    logic [14:0] expect_word;
    for (int b = 0; b < group_buckets(g); b++) begin
      seen        = ram_bucket[bucket_address(g, b)];
      expect_word = ref_bucket[bucket_address(g, b)];
      if ((seen[14] !== expect_word[14]) || (expect_word[14] && (seen[13:0] !== expect_word[13:0]))) return b;
    end
    return -1;
  endfunction

  // Judges one status against the reference and the accesses made since the
  // previous status
  function automatic void check_status(input status_t status, input frame_t frame, input access_t accesses[$]);
    effect_t         effect;
    string           name;
    int unsigned     before_fails;
    int              mismatch;
    int unsigned     bucket_reads;
    int unsigned     group_accesses;
    int unsigned     writes_seen [$];
    longint unsigned count_done;
    longint unsigned first_write;
    longint unsigned last_bucket_write;
    longint unsigned group_write_cycle;
    int unsigned     group_writes;
    bit              in_region;

    before_fails = failed;
    name         = frame_name(frame);
    effect       = ref_execute(frame);

    if (status.data[15:0] !== frame.beat[31:16]) begin
      fail($sformatf("%s: status seq %h", name, status.data[15:0]));
    end
    if (status.data[18:16] !== effect.code) begin
      fail($sformatf("%s: status code %0d, expected %s", name, status.data[18:16], effect.code.name()));
    end

    // Accesses of this command
    bucket_reads      = 0;
    group_accesses    = 0;
    group_writes      = 0;
    count_done        = 0;
    first_write       = '1;
    last_bucket_write = 0;
    group_write_cycle = 0;
    foreach (accesses[i]) begin
      if (failed > before_fails + 4) break;
      if ((accesses[i].op == MAINT_GROUP_READ) || (accesses[i].op == MAINT_GROUP_WRITE)) begin
        group_accesses++;
        if (accesses[i].addr != effect.group) begin
          fail($sformatf("%s: %s of group %0d", name, accesses[i].op.name(), accesses[i].addr));
        end
      end else begin
        in_region = (effect.buckets != 0) && (accesses[i].addr >= effect.base * UNIT_BUCKETS) &&
                    (accesses[i].addr < effect.base * UNIT_BUCKETS + effect.buckets);
        if (!in_region) begin
          fail($sformatf("%s: %s of bucket %0d, outside the group's region", name, accesses[i].op.name(),
                         accesses[i].addr));
        end
      end
      if (accesses[i].op == MAINT_BUCKET_READ) begin
        if (effect.counted && (bucket_reads < effect.buckets)) begin
          if (accesses[i].addr != effect.base * UNIT_BUCKETS + bucket_reads) begin
            fail($sformatf("%s: count pass read %0d at bucket %0d, out of order", name, bucket_reads,
                           accesses[i].addr - effect.base * UNIT_BUCKETS));
          end
          if (bucket_reads + 1 == effect.buckets) count_done = accesses[i].cycle + RSP_DELAY;
        end else if (effect.counted && (bucket_reads < 2 * effect.buckets) &&
                     (accesses[i].addr != effect.base * UNIT_BUCKETS + bucket_reads - effect.buckets)) begin
          fail($sformatf("%s: rewrite pass read %0d at bucket %0d, out of order", name, bucket_reads - effect.buckets,
                         accesses[i].addr - effect.base * UNIT_BUCKETS));
        end
        bucket_reads++;
      end
      if ((accesses[i].op == MAINT_BUCKET_WRITE) || (accesses[i].op == MAINT_GROUP_WRITE)) begin
        if (accesses[i].cycle < first_write) first_write = accesses[i].cycle;
      end
      if (accesses[i].op == MAINT_BUCKET_WRITE) begin
        writes_seen.push_back(accesses[i].addr);
        last_bucket_write = accesses[i].cycle;
        if (accesses[i].cycle < freed_unit_until[accesses[i].addr / UNIT_BUCKETS]) begin
          fail($sformatf("%s: bucket %0d written %0d cycles after its region's group-absent write", name,
                         accesses[i].addr, accesses[i].cycle - unit_free_cycle[accesses[i].addr / UNIT_BUCKETS]));
        end
      end
      if (accesses[i].op == MAINT_GROUP_WRITE) begin
        group_writes++;
        group_write_cycle = accesses[i].cycle;
      end
    end

    if (group_accesses > 2) fail($sformatf("%s: %0d group accesses, at most 2", name, group_accesses));
    if (bucket_reads > 2 * effect.buckets) fail($sformatf("%s: %0d bucket reads", name, bucket_reads));
    if ((effect.code == ECMP_STS_MALFORMED) && (accesses.size() != 0)) begin
      fail($sformatf("%s: malformed command made %0d accesses", name, accesses.size()));
    end

    if (effect.code != ECMP_STS_OK) begin
      if (first_write != '1) fail($sformatf("%s: refused command wrote the tables", name));
    end else begin
      // Minimum disruption: exactly the buckets the rule rewrites, in order
      if (writes_seen.size() != effect.written.size()) begin
        fail($sformatf("%s: %0d bucket writes, expected %0d", name, writes_seen.size(), effect.written.size()));
      end else begin
        foreach (writes_seen[i]) begin
          if (writes_seen[i] != effect.written[i]) begin
            fail($sformatf("%s: bucket write %0d at %0d, expected %0d", name, i, writes_seen[i], effect.written[i]));
            break;
          end
        end
      end
      if ((effect.opcode != ECMP_REPLACE) && (group_writes != 1)) begin
        fail($sformatf("%s: %0d group writes", name, group_writes));
      end
      if ((effect.opcode == ECMP_CREATE) && (group_write_cycle < last_bucket_write)) begin
        fail($sformatf("%s: group made active before its buckets were emptied", name));
      end
      if (effect.opcode == ECMP_DESTROY) begin
        if (status.offered < group_write_cycle + DRAIN) begin
          fail($sformatf("%s: answered %0d cycles after the group-absent write", name,
                         status.offered - group_write_cycle));
        end
        for (int u = effect.base; u < effect.base + effect.buckets / UNIT_BUCKETS; u++) begin
          freed_unit_until[u] = group_write_cycle + DRAIN;
          unit_free_cycle[u]  = group_write_cycle;
        end
      end
    end
    if (effect.counted && (first_write != '1) && (first_write <= count_done)) begin
      fail($sformatf("%s: write %0d cycles before the count pass's last read data", name,
                     longint'(count_done) - longint'(first_write) + 1));
    end

    // Table contents after the status
    if (!group_word_matches(effect.group)) begin
      fail($sformatf("%s: group word %h, reference active %0d base %0d class %0d members %0d", name,
                     ram_group[effect.group], ref_group[effect.group].active, ref_group[effect.group].base,
                     ref_group[effect.group].size_class, ref_group[effect.group].members));
    end
    if (ref_group[effect.group].active) begin
      mismatch = bucket_mismatch(effect.group);
      if (mismatch >= 0) begin
        fail($sformatf("%s: bucket %0d holds %h, reference %h", name, mismatch,
                       ram_bucket[bucket_address(effect.group, mismatch)],
                       ref_bucket[bucket_address(effect.group, mismatch)]));
      end
    end

    // Register outputs
    if (rewrite_pulses != (((effect.code == ECMP_STS_OK) && effect.counted) ? writes_seen.size() : 0)) begin
      fail($sformatf("%s: %0d rewrite pulses for %0d bucket writes", name, rewrite_pulses, writes_seen.size()));
    end
    if (status.free_buckets != ref_free_buckets()) begin
      fail($sformatf("%s: %0d free buckets, expected %0d", name, status.free_buckets, ref_free_buckets()));
    end
    if (status.groups != ref_active_groups()) begin
      fail($sformatf("%s: %0d groups, expected %0d", name, status.groups, ref_active_groups()));
    end

    // Command time bound, for a command sent to an idle engine
    if (measure_next) begin
      measure_next = 1'b0;
      figure_q.push_back('{name: measure_name, cycles: status.offered - frame.transfer_cycle,
                           bound: command_bound(effect.opcode, effect.buckets)});
      if (status.offered - frame.transfer_cycle > command_bound(effect.opcode, effect.buckets)) begin
        fail($sformatf("%s: status offered %0d cycles after the transfer, bound %0d", name,
                       status.offered - frame.transfer_cycle, command_bound(effect.opcode, effect.buckets)));
      end
    end

    code_seen[effect.opcode][effect.code]++;
    if (failed == before_fails) passed++;
  endfunction

  function automatic longint unsigned command_bound(input int opcode, input int buckets);
    if (opcode == ECMP_CREATE) return share_n * (buckets + 2) + 400;
    if (opcode == ECMP_DESTROY) return share_n * 2 + 400;
    return share_n * (3 * buckets + 2) + 400;
  endfunction

  // Statuses are judged at the falling edge, once the rising edge of their
  // transfer has applied every access
  longint unsigned judged_cycle;

  always @(negedge clk) begin
    status_t status;
    frame_t  frame;
    access_t accesses [$];
    while (rst_n && (status_q.size() != 0)) begin
      status = status_q.pop_front();
      if (frame_q.size() == 0) begin
        fail($sformatf("status %h with no command", status.data));
        continue;
      end
      frame    = frame_q.pop_front();
      accesses = {};
      while ((access_q.size() != 0) && (access_q[0].cycle <= status.transferred)) begin
        accesses.push_back(access_q.pop_front());
      end
      check_status(status, frame, accesses);
      rewrite_pulses = 0;
    end
    judged_cycle = cycle;
  end

  // The cases act only here, at the falling edge once its statuses are
  // judged. The clocked processes then read what the cases set, and the cases
  // read the reference, in the same order on every simulator.
  task automatic settle();
    @(negedge clk);
    wait (judged_cycle == cycle);
  endtask

  // Everything in flight is dropped by a reset
  always @(negedge rst_n) begin
    statuses_seen  = frames_accepted;
    frame_q        = {};
    status_q       = {};
    access_q       = {};
    rewrite_pulses = 0;
    measure_next   = 1'b0;
    for (int u = 0; u < UNITS; u++) freed_unit_until[u] = 0;
  end

  // ===========================================================================
  // Figures
  // ===========================================================================

  function automatic string padded(input string text, input int width);
    string result;
    result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  // Every refusal and both ok and malformed for every opcode
  function automatic void print_codes();
    string line;
    $display("Statuses by opcode and code (ok, malformed, absent, exists, full, limit):");
    for (int opcode = 0; opcode < 16; opcode++) begin
      line = $sformatf("  %s", padded(opcode_name(opcode), 12));
      for (int code = 0; code < ECMP_STATUS_CODES; code++) line = {line, $sformatf(" %6d", code_seen[opcode][code])};
      if ((opcode >= ECMP_CREATE) && (opcode <= ECMP_REPLACE)) $display("%s", line);
    end
    if ((code_seen[ECMP_CREATE][ECMP_STS_EXISTS] == 0) || (code_seen[ECMP_CREATE][ECMP_STS_FULL] == 0) ||
        (code_seen[ECMP_DESTROY][ECMP_STS_ABSENT] == 0) || (code_seen[ECMP_ADD][ECMP_STS_LIMIT] == 0) ||
        (code_seen[ECMP_ADD][ECMP_STS_EXISTS] == 0) || (code_seen[ECMP_REMOVE][ECMP_STS_ABSENT] == 0) ||
        (code_seen[ECMP_REPLACE][ECMP_STS_EXISTS] == 0) || (code_seen[ECMP_REPLACE][ECMP_STS_ABSENT] == 0)) begin
      fail("a refusal was never given");
    end
    for (int opcode = ECMP_CREATE; opcode <= ECMP_REPLACE; opcode++) begin
      if ((code_seen[opcode][ECMP_STS_OK] == 0) || (code_seen[opcode][ECMP_STS_MALFORMED] == 0)) begin
        fail($sformatf("%s never answered both ok and malformed", opcode_name(opcode)));
      end
    end
  endfunction

  function automatic void print_figures();
    print_codes();
    $display("Initialization, worst of every reset: %0d cycles (bound %0d)", init_cycles_worst, INIT_BOUND);
    $display("Command times, transfer to status offered, with MAINT_RSP_DELAY %0d:", RSP_DELAY);
    foreach (figure_q[i]) begin
      $display("  %s %8d cycles, bound %8d", padded(figure_q[i].name, 40), figure_q[i].cycles, figure_q[i].bound);
    end
  endfunction
