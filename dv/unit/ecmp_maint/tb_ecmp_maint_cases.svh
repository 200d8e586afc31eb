// =============================================================================
// tb_ecmp_maint_cases.svh : directed and random command cases
// =============================================================================

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic case_basic();
    $display("[%0d] case: create, add, replace, remove, destroy", cycle);
    run(ECMP_CREATE, 5, 64);
    for (int i = 0; i < 3; i++) run(ECMP_ADD, 5, 0, member_nh(i));
    run(ECMP_REPLACE, 5, 0, member_nh(1), member_nh(7));
    run(ECMP_REMOVE, 5, 0, member_nh(0));
    run(ECMP_CREATE, 6, 256);
    for (int i = 0; i < 5; i++) run(ECMP_ADD, 6, 0, member_nh(10 + i));
    run(ECMP_REMOVE, 6, 0, member_nh(12));
    run(ECMP_REMOVE, 5, 0, member_nh(7));
    run(ECMP_REMOVE, 5, 0, member_nh(2));
    run(ECMP_ADD, 5, 0, member_nh(3));
    run(ECMP_DESTROY, 5);
    run(ECMP_DESTROY, 6);
  endtask

  task automatic case_malformed();
    logic [ECMP_CMD_W-1:0] beat;
    $display("[%0d] case: malformed commands", cycle);
    run(ECMP_CREATE, 9, 128);
    run(ECMP_ADD, 9, 0, member_nh(1));
    send_frame(beat_of(0, 9));
    send_frame(beat_of(6, 9));
    send_frame(beat_of(15, 9));
    beat = beat_of(ECMP_ADD, 9, 0, member_nh(2));
    beat[7] = 1'b1;
    send_frame(beat);
    beat = beat_of(ECMP_ADD, 9, 0, member_nh(2));
    beat[78] = 1'b1;
    send_frame(beat);
    beat = beat_of(ECMP_REPLACE, 9, 0, member_nh(1), member_nh(3));
    beat[127] = 1'b1;
    send_frame(beat);
    send(ECMP_DESTROY, 1024);
    send(ECMP_CREATE, 16'hFFFF, 64);
    send(ECMP_CREATE, 10, 32);
    send(ECMP_CREATE, 10, 96);
    send(ECMP_CREATE, 10, 8192);
    send(ECMP_CREATE, 10, 0);
    send(ECMP_CREATE, 10, 64, member_nh(1));
    send(ECMP_DESTROY, 9, 64);
    send(ECMP_ADD, 9, 64, member_nh(2));
    send(ECMP_ADD, 9, 0, member_nh(2), member_nh(3));
    send(ECMP_REMOVE, 9, 0, member_nh(1), member_nh(3));
    send(ECMP_ADD, 9, 0, 16'h3C00);
    send(ECMP_ADD, 9, 0, 16'h3FFF);
    send(ECMP_REPLACE, 9, 0, member_nh(1), 16'h3C05);
    wait_idle();

    // Multi-beat frames are answered once with the seq of their first beat
    send_frame(beat_of(ECMP_ADD, 9, 0, member_nh(2)), 2);
    send_frame(beat_of(ECMP_CREATE, 11, 64), 3);
    gap_percent = 95;
    send_frame(beat_of(ECMP_CREATE, 11, 64), 4);
    gap_percent = 0;
    run(ECMP_ADD, 9, 0, member_nh(2));

    // The range check takes the GROUP_BASE of the transfer cycle
    cfg_group_base <= 14'h0400;
    settle();
    run(ECMP_ADD, 9, 0, 16'h3C01);
    run(ECMP_ADD, 9, 0, 16'h0401);
    run(ECMP_REMOVE, 9, 0, 16'h3C01);
    run(ECMP_REPLACE, 9, 0, member_nh(1), 16'h07FF);
    run(ECMP_REPLACE, 9, 0, member_nh(1), 16'h0800);
    cfg_group_base <= DEFAULT_GROUP_BASE;
    settle();
    run(ECMP_DESTROY, 9);
  endtask

  // Member-dependent refusals come from the count pass before any write
  task automatic case_refusals();
    $display("[%0d] case: refusals and their order", cycle);
    run(ECMP_ADD, 20, 0, member_nh(1));
    run(ECMP_REMOVE, 20, 0, member_nh(1));
    run(ECMP_REPLACE, 20, 0, member_nh(1), member_nh(2));
    run(ECMP_DESTROY, 20);
    run(ECMP_CREATE, 20, 128);
    run(ECMP_CREATE, 20, 64);
    run(ECMP_REMOVE, 20, 0, member_nh(1));
    run(ECMP_REPLACE, 20, 0, member_nh(1), member_nh(1));
    for (int i = 0; i < 4; i++) run(ECMP_ADD, 20, 0, member_nh(i));
    run(ECMP_ADD, 20, 0, member_nh(2));
    run(ECMP_REMOVE, 20, 0, member_nh(9));
    run(ECMP_REPLACE, 20, 0, member_nh(1), member_nh(0));
    run(ECMP_REPLACE, 20, 0, member_nh(3), member_nh(3));
    run(ECMP_REPLACE, 20, 0, member_nh(9), member_nh(0));
    run(ECMP_REPLACE, 20, 0, member_nh(9), member_nh(8));
    run(ECMP_REPLACE, 20, 0, member_nh(0), member_nh(8));
    run(ECMP_REMOVE, 20, 0, member_nh(0));
    run(ECMP_REPLACE, 20, 0, member_nh(0), member_nh(9));
  endtask

  // 64 members of one bucket each, then removals at both ends of the list
  task automatic fill_group(input int g, input int buckets, input int count, input int first);
    run(ECMP_CREATE, g, buckets);
    for (int i = 0; i < count; i++) run(ECMP_ADD, g, 0, member_nh(first + i));
  endtask

  task automatic case_member_limit();
    logic [MEMBER_W-1:0] members [$];
    $display("[%0d] case: 64 members, removal of the first and last seen", cycle);
    gap_percent = 0;
    fill_group(30, 64, 64, 100);
    run(ECMP_ADD, 30, 0, member_nh(100));
    run(ECMP_ADD, 30, 0, member_nh(200));
    void'(members_of(30, members));
    run(ECMP_REMOVE, 30, 0, members[0]);
    run(ECMP_ADD, 30, 0, member_nh(200));
    run(ECMP_ADD, 30, 0, member_nh(201));
    fill_group(31, 64, 64, 100);
    void'(members_of(31, members));
    run(ECMP_REMOVE, 31, 0, members[63]);
    void'(members_of(31, members));
    run(ECMP_REMOVE, 31, 0, members[0]);
    run(ECMP_ADD, 31, 0, member_nh(202));
    fill_group(32, 128, 64, 300);
    void'(members_of(32, members));
    run(ECMP_REMOVE, 32, 0, members[0]);
    run(ECMP_ADD, 32, 0, member_nh(299));
    for (int g = 30; g <= 32; g++) run(ECMP_DESTROY, g);
  endtask

  // The worked example of the rebalance rule: counts 11, 11, 11, 11, 10, 10
  // and the member at index 0 removed. Seven members less the first give
  // those counts.
  task automatic case_example();
    logic [MEMBER_W-1:0] members [$];
    int                  counts [$];
    int                  taken [5];
    logic [14:0]         held_before [64];
    int                  index;
    $display("[%0d] case: worked example of the rebalance rule", cycle);
    fill_group(40, 64, 7, 50);
    run(ECMP_REMOVE, 40, 0, member_nh(50));
    void'(members_of(40, members));
    counts = {};
    for (int i = 0; i < work_size; i++) counts.push_back(work_count[i]);
    if ((counts.size() != 6) || (counts[0] != 11) || (counts[1] != 11) || (counts[2] != 11) || (counts[3] != 11) ||
        (counts[4] != 10) || (counts[5] != 10)) begin
      fail($sformatf("example setup: counts %p in first-seen order", counts));
      return;
    end
    for (int b = 0; b < 64; b++) held_before[b] = ram_bucket[bucket_address(40, b)];
    run(ECMP_REMOVE, 40, 0, members[0]);
    taken = '{0, 0, 0, 0, 0};
    for (int b = 0; b < 64; b++) begin
      if (held_before[b] == {1'b1, members[0]}) begin
        index = -1;
        for (int i = 1; i < 6; i++) begin
          if (ram_bucket[bucket_address(40, b)] == {1'b1, members[i]}) index = i;
        end
        if (index < 0) fail($sformatf("example: bucket %0d of the removed member went nowhere", b));
        else taken[index-1]++;
      end
    end
    if ((taken[0] == 2) && (taken[1] == 2) && (taken[2] == 2) && (taken[3] == 3) && (taken[4] == 2)) passed++;
    else fail($sformatf("example: buckets given %p, expected 2, 2, 2, 3, 2", taken));
    run(ECMP_DESTROY, 40);
  endtask

  // A DESTROY with its region taken again by the next CREATE
  task automatic case_drain();
    $display("[%0d] case: DESTROY then CREATE of the same region", cycle);
    idle_percent      = 100;
    sts_ready_percent = 100;
    for (int round = 0; round < 4; round++) begin
      run(ECMP_CREATE, 50, 64 << round);
      run(ECMP_ADD, 50, 0, member_nh(1));
      send(ECMP_DESTROY, 50);
      send(ECMP_CREATE, 51, 64 << round);
      send(ECMP_ADD, 51, 0, member_nh(2));
      send(ECMP_DESTROY, 51);
      send(ECMP_CREATE, 50, 64 << round);
      send(ECMP_DESTROY, 50);
      wait_idle();
    end
    idle_percent = 50;
  endtask

  // Status held back until the command queue is full
  task automatic case_queue_full();
    int unsigned held;
    $display("[%0d] case: command queue full under status backpressure", cycle);
    sts_hold = 1'b1;
    for (int i = 0; i < 12; i++) send(ECMP_DESTROY, 60 + i);
    repeat (400) settle();
    held = frame_q.size();
    if ((held != CMD_QUEUE_DEPTH) || cmd_tready) begin
      fail($sformatf("status held: %0d commands taken, cmd_tready %0d", held, cmd_tready));
    end else begin
      passed++;
    end
    sts_hold = 1'b0;
    wait_idle();
  endtask

  // Every group at 64 buckets, then mixed sizes until full
  task automatic case_all_groups();
    int unsigned size_class;
    int unsigned g;
    $display("[%0d] case: 1,024 groups at 64 buckets, then mixed sizes", cycle);
    idle_percent      = 90;
    sts_ready_percent = 90;
    for (int group = 0; group < GROUPS; group++) send(ECMP_CREATE, group, 64);
    wait_idle();
    if (ref_free_buckets() != 0) fail("all groups created, buckets still free");
    send(ECMP_CREATE, 7, 64);
    send(ECMP_DESTROY, 8);
    send(ECMP_CREATE, 8, 128);
    send(ECMP_CREATE, 9, 64);
    wait_idle();

    // Lone free units are taken before a free pair is split
    send(ECMP_DESTROY, 2);
    send(ECMP_DESTROY, 3);
    send(ECMP_DESTROY, 13);
    send(ECMP_CREATE, 2, 64);
    send(ECMP_CREATE, 3, 64);
    send(ECMP_CREATE, 8, 64);
    send(ECMP_CREATE, 13, 128);
    send(ECMP_CREATE, 13, 64);
    wait_idle();
    for (int round = 0; round < 60; round++) begin
      repeat (3) send(ECMP_DESTROY, random_stim() % GROUPS);
      size_class = random_stim() % 4;
      g          = random_stim() % GROUPS;
      send(ECMP_CREATE, g, 64 << size_class);
      send(ECMP_CREATE, (g + 1) % GROUPS, 64 << (random_stim() % 3));
      if (round % 10 == 0) send(ECMP_ADD, g, 0, member_nh(round));
    end
    wait_idle();
    for (int group = 0; group < 64; group++) send(ECMP_DESTROY, group * 16);
    send(ECMP_CREATE, 3, 1024);
    send(ECMP_CREATE, 4, 4096);
    wait_idle();
    idle_percent      = 50;
    sts_ready_percent = 100;
  endtask

  // Reset while a rewrite pass is writing, then a command in the first
  // cycle cmd_tready is high
  task automatic case_reset_mid();
    int writes;
    int ready_wait;
    $display("[%0d] case: reset in mid-command", cycle);
    reset_engine();
    run(ECMP_CREATE, 70, 512);
    run(ECMP_ADD, 70, 0, member_nh(1));
    run(ECMP_ADD, 70, 0, member_nh(2));
    send(ECMP_ADD, 70, 0, member_nh(3));
    send(ECMP_CREATE, 71, 64);
    writes = 0;
    for (int wait_cycles = 0; writes < 40; wait_cycles++) begin
      settle();
      if (fe_maint_grant && (maint_fe_req.op == MAINT_BUCKET_WRITE)) writes++;
      if (wait_cycles > IDLE_TIMEOUT) begin
        fail("no rewrite pass to reset in");
        break;
      end
    end

    // The next command waits on the stream through reset and initialization
    rst_n <= 1'b0;
    repeat (3) settle();
    ref_reset();
    send(ECMP_CREATE, 70, 64);
    rst_n <= 1'b1;
    wait_init();
    ready_wait = 0;
    while (!cmd_tready) begin
      settle();
      ready_wait++;
    end
    if (ready_wait > 2) fail($sformatf("cmd_tready rose %0d cycles after initialization", ready_wait));
    wait_idle();
    run(ECMP_ADD, 70, 0, member_nh(4));
    run(ECMP_CREATE, 72, 64);

    // A reset with statuses waiting and the queue full
    sts_hold = 1'b1;
    for (int i = 0; i < 6; i++) send(ECMP_ADD, 72, 0, member_nh(10 + i));
    wait_sent();
    repeat (200) settle();
    reset_engine();
    sts_hold = 1'b0;
    run(ECMP_CREATE, 72, 64);
    run(ECMP_ADD, 72, 0, member_nh(9));
  endtask

  // Resets at random points of random commands, each with the next command
  // held on the stream through reset and initialization
  task automatic case_reset_random();
    int unsigned pick;
    $display("[%0d] case: resets at random points", cycle);
    reseed_stim(17);
    idle_percent = 60;
    for (int round = 0; round < 8; round++) begin
      run(ECMP_CREATE, 90, 256);
      run(ECMP_ADD, 90, 0, member_nh(1));
      run(ECMP_ADD, 90, 0, member_nh(2));
      pick = random_stim() % 5;
      case (pick)
        0: send(ECMP_DESTROY, 90);
        1: send(ECMP_CREATE, 91, 1024);
        2: send(ECMP_ADD, 90, 0, member_nh(3));
        3: send(ECMP_REMOVE, 90, 0, member_nh(1));
        default: send(ECMP_REPLACE, 90, 0, member_nh(2), member_nh(4));
      endcase
      wait_sent();
      repeat (random_stim() % 1500) settle();
      rst_n <= 1'b0;
      repeat (1 + random_stim() % 3) settle();
      ref_reset();
      send(ECMP_CREATE, 90, 64);
      rst_n <= 1'b1;
      wait_init();
      wait_idle();
      run(ECMP_ADD, 90, 0, member_nh(5));
      run(ECMP_DESTROY, 90);
    end
    idle_percent = 50;
  endtask

  // ===========================================================================
  // Command times in grant-limited runs
  // ===========================================================================

  task automatic case_bound();
    $display("[%0d] case: command times at MAINT_SHARE 8 with no idle slot", cycle);
    share_n           = 8;
    idle_percent      = 0;
    sts_ready_percent = 100;
    gap_percent       = 0;
    run_measured("CREATE, 64 buckets", ECMP_CREATE, 80, 64);
    run_measured("ADD first member, 64 buckets", ECMP_ADD, 80, 0, member_nh(1));
    run_measured("ADD, 64 buckets", ECMP_ADD, 80, 0, member_nh(2));
    run_measured("REMOVE, 64 buckets", ECMP_REMOVE, 80, 0, member_nh(1));
    run_measured("DESTROY, 64 buckets", ECMP_DESTROY, 80);
    run_measured("CREATE, 4,096 buckets", ECMP_CREATE, 81, 4096);

    // A first member and a last member write every bucket, the worst case
    run_measured("ADD first member, 4,096 buckets", ECMP_ADD, 81, 0, member_nh(20));
    run_measured("REMOVE last member, 4,096 buckets", ECMP_REMOVE, 81, 0, member_nh(20));
    idle_percent = 95;
    for (int i = 0; i < 4; i++) run(ECMP_ADD, 81, 0, member_nh(20 + i));
    idle_percent = 0;
    run_measured("ADD, 4,096 buckets", ECMP_ADD, 81, 0, member_nh(30));
    run_measured("REMOVE, 4,096 buckets", ECMP_REMOVE, 81, 0, member_nh(21));
    run_measured("REPLACE, 4,096 buckets", ECMP_REPLACE, 81, 0, member_nh(22), member_nh(31));
    run_measured("DESTROY, 4,096 buckets", ECMP_DESTROY, 81);
    idle_percent = 50;
  endtask

  // ===========================================================================
  // Random commands
  // ===========================================================================

  // A member of the group when from_group is set and it has one, else a
  // next hop drawn from 90
  function automatic logic [MEMBER_W-1:0] random_member(input logic [MEMBER_W-1:0] members[$], input bit from_group);
    if (from_group && (members.size() != 0)) return members[random_stim()%members.size()];
    return member_nh(random_stim() % 90);
  endfunction

  // Draws are made one statement at a time, because the order in which a
  // simulator evaluates the arguments of one call is not defined
  task automatic random_command(input int unsigned groups[$]);
    logic [MEMBER_W-1:0] members    [$];
    logic [MEMBER_W-1:0] member;
    logic [MEMBER_W-1:0] new_member;
    int unsigned         g;
    int unsigned         pick;
    int unsigned         size_class;
    int unsigned         beats;
    g    = groups[random_stim()%groups.size()];
    void'(members_of(g, members));
    pick = random_stim() % 100;
    if ((random_stim() % 4 != 0) && !ref_group[g].active) pick = 0;
    if (pick < 8) begin
      if (random_stim() % 8 == 0) size_class = random_stim() % 7;
      else size_class = random_stim() % 3;
      send(ECMP_CREATE, g, 64 << size_class);
    end else if (pick < 12) begin
      send(ECMP_DESTROY, g);
    end else if (pick < 55) begin
      member = random_member(members, random_stim() % 8 == 0);
      send(ECMP_ADD, g, 0, member);
    end else if (pick < 75) begin
      member = random_member(members, random_stim() % 4 != 0);
      send(ECMP_REMOVE, g, 0, member);
    end else if (pick < 93) begin
      member     = random_member(members, random_stim() % 4 != 0);
      new_member = random_member(members, random_stim() % 6 == 0);
      send(ECMP_REPLACE, g, 0, member, new_member);
    end else begin
      size_class = random_stim() % 2;
      beats      = 1 + random_stim() % 2;
      send_frame(beat_of(ECMP_ADD, g, size_class, member_nh(1)), beats);
    end
  endtask

  task automatic case_random(input int seed, input int commands);
    int unsigned groups [$];
    int unsigned burst;
    $display("[%0d] case: %0d random commands, seed %0d", cycle, commands, seed);
    reseed_stim(seed);
    share_n           = 2 + random_stim() % 10;
    idle_percent      = random_stim() % 101;
    sts_ready_percent = 30 + random_stim() % 71;
    gap_percent       = random_stim() % 50;
    groups            = {};
    repeat (6) groups.push_back(random_stim() % GROUPS);
    for (int sent = 0; sent < commands; sent += burst) begin
      burst = 1 + random_stim() % 4;
      repeat (burst) random_command(groups);
      wait_idle();
    end
    for (int i = 0; i < groups.size(); i++) run(ECMP_DESTROY, groups[i]);
    share_n           = DEFAULT_MAINT_SHARE;
    idle_percent      = 50;
    sts_ready_percent = 100;
    gap_percent       = 0;
  endtask

  // ===========================================================================
  // Order of the cases
  // ===========================================================================

  task automatic run_cases();
    case_basic();
    case_malformed();
    case_refusals();
    case_member_limit();
    case_example();
    case_drain();
    case_queue_full();
    for (int seed = 1; seed <= 4; seed++) case_random(seed, 150);
    reset_engine();
    case_all_groups();
    case_reset_mid();
    case_reset_random();
    case_bound();
  endtask
