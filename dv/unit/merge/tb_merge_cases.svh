// =============================================================================
// tb_merge_cases.svh : directed and random merge cases
// =============================================================================

  // Default route
  task automatic case_default();
    add(0, 32'h0, 0, 77);
    add(1, 32'h0, 0, 78);
    add(0, 32'h0, 0, 79);
    del(0, 32'h0, 0);
    del(1, 32'h0, 0);
  endtask

  // Level 1, single groups and runs of groups
  task automatic case_level1();
    add(0, 32'h0A00_0000, 8, 10);
    add(0, 32'h0A01_0000, 16, 11);
    add(0, 32'h0A02_0000, 15, 12);
    add(0, 32'h0A00_0000, 12, 13);
    add(0, 32'h0A01_0000, 16, 14);
    add(0, 32'h0B00_0000, 10, 15);
    add(0, 32'h4000_0000, 2, 16);
    add(0, 32'h0000_0000, 1, 17);
    del(0, 32'h0A00_0000, 12);
    del(0, 32'h0A01_0000, 16);
    del(0, 32'h0A00_0000, 8);
    del(0, 32'h4000_0000, 2);
    add(1, 32'hC0A8_0000, 16, 20);
    add(1, 32'hC0A9_0000, 16, 20);
    delete_all(0);
    delete_all(1);
    expect_no_blocks("level 1");
  endtask

  // Level 2 creation, covers, removal and DR-2 siblings
  task automatic case_level2();
    add(0, 32'h0A00_0000, 8, 30);
    add(0, 32'h0A01_0200, 24, 31);
    add(0, 32'h0A01_0300, 24, 32);
    add(0, 32'h0A01_0000, 20, 33);
    add(0, 32'h0A01_0000, 16, 34);
    del(0, 32'h0A01_0000, 16);
    add(0, 32'h0A01_0000, 12, 35);
    del(0, 32'h0A01_0200, 24);
    del(0, 32'h0A01_0000, 20);
    del(0, 32'h0A01_0300, 24);
    del(0, 32'h0A00_0000, 12);

    // Sibling /17s with one next hop
    add(0, 32'h0A01_0000, 17, 40);
    add(0, 32'h0A01_8000, 17, 40);
    del(0, 32'h0A01_0000, 17);
    del(0, 32'h0A01_8000, 17);
    delete_all(0);
    expect_no_blocks("level 2");
  endtask

  // Sparse to dense and back
  task automatic case_dense();
    add(0, 32'h1400_0000, 8, 50);
    for (int i = 0; i < 20; i++) begin
      add(0, 32'h1405_0000 | (i * 2) << 8, 24, 51 + i);
    end
    add(0, 32'h1405_0000, 17, 90);
    for (int i = 0; i < 20; i += 2) begin
      del(0, 32'h1405_0000 | (i * 2) << 8, 24);
    end

    // Back to sparse at exactly eight intervals, then seven
    for (int i = 1; i < 15; i += 2) begin
      del(0, 32'h1405_0000 | (i * 2) << 8, 24);
    end
    del(0, 32'h1405_1E00, 24);
    add(0, 32'h1405_1E00, 24, 91);
    delete_all(0);
    expect_no_blocks("dense");
  endtask

  // Level 3, chunk creation of both levels and removal cascades
  task automatic case_level3();
    add(0, 32'h0A02_0304, 32, 60);
    add(0, 32'h0A02_0305, 32, 61);
    add(0, 32'h0A02_0300, 25, 62);
    add(0, 32'h0A02_0380, 25, 62);
    add(0, 32'h0A02_0300, 24, 63);
    add(0, 32'h0A02_0000, 16, 64);
    del(0, 32'h0A02_0300, 25);
    del(0, 32'h0A02_0304, 32);
    add(0, 32'h0A02_0400, 26, 65);
    del(0, 32'h0A02_0305, 32);
    del(0, 32'h0A02_0380, 25);
    del(0, 32'h0A02_0300, 24);
    del(0, 32'h0A02_0400, 26);
    del(0, 32'h0A02_0000, 16);
    expect_no_blocks("level 3");
  endtask

  // /32 churn under a /8, every block returned
  task automatic case_churn();
    bit [31:0] host;
    add(1, 32'h2100_0000, 8, 70);
    for (int n = 0; n < 60; n++) begin
      host = 32'h2100_0000 | ($urandom & 32'h0003_0F0F);
      if (($urandom % 3 == 0) && (table_q[1].size() > 1)) begin
        automatic int pick = 1 + $urandom % (table_q[1].size() - 1);
        del(1, table_q[1][pick].prefix, table_q[1][pick].len);
      end else begin
        add(1, host, 32, 100 + n);
      end
    end
    delete_all(1);
    expect_no_blocks("churn");
  endtask

  // Short routes over many groups
  task automatic case_short();
    add(1, 32'h8000_0000, 1, 80);
    note_time("/1 add over 512 groups");
    add(1, 32'h8100_0000, 8, 81);
    add(1, 32'h8100_0000, 24, 82);
    add(1, 32'hC000_0000, 3, 83);
    add(1, 32'h9000_0000, 4, 84);
    note_time("/4 add over 64 groups");
    del(1, 32'h9000_0000, 4);
    note_time("/4 delete over 64 groups");
    del(1, 32'h8000_0000, 1);
    note_time("/1 delete over 512 groups");
    delete_all(1);
    expect_no_blocks("short");
  endtask

  // A short route over four groups that hold a chunk at every position
  task automatic case_short_covers();
    token_period = 1;
    check_each   = 1'b0;
    for (int i = 0; i < 256; i++) begin
      add(1, 32'h2400_0100 | (i << 16), 24, 600 + i % 8);
    end
    check_each   = 1'b1;
    token_period = 8;
    add(1, 32'h2400_0000, 8, 610);
    note_time("/8 add over 256 chunk covers");
    add(1, 32'h2400_0000, 7, 611);
    note_time("/7 add over 256 chunk covers");
    del(1, 32'h2400_0000, 8);
    note_time("/8 delete over 256 chunk covers");
    token_period = 1;
    check_each   = 1'b0;
    delete_all(1);
    check_each   = 1'b1;
    token_period = 8;
    check_trie(1, 32'h2400_0000, 8);
    expect_no_blocks("short covers");
  endtask

  // Random lengths, spread over a few /16s or packed into one /20
  task automatic case_random(input int steps, input bit packed_prefixes);
    bit [31:0] prefix;
    int        len;
    for (int n = 0; n < steps; n++) begin
      len    = 1 + $urandom % 32;
      prefix = {8'd10, 6'd0, 2'($urandom), 16'($urandom)};
      if (packed_prefixes) begin
        prefix = {20'h0A010, 4'($urandom % 3), 8'($urandom)};
        len    = 17 + $urandom % 16;
      end
      if ($urandom % 4 == 0) begin
        len = 1 + $urandom % 16;
      end
      if (($urandom % 3 == 0) && (table_q[0].size() > 0)) begin
        automatic int pick = $urandom % table_q[0].size();
        del(0, table_q[0][pick].prefix, table_q[0][pick].len);
      end else begin
        add(0, prefix & mask_of(len), len, 200 + $urandom % 50);
      end
    end
    delete_all(0);
    expect_no_blocks("random");
  endtask

  // DR-1, a /16 over 256 /24s each holding host routes, at one token in eight
  task automatic case_dr1();
    longint unsigned add_cycles;
    longint unsigned del_cycles;
    longint unsigned l24_cycles;
    token_period = 1;
    check_each   = 1'b0;
    for (int i = 0; i < 256; i++) begin
      add(0, 32'h3200_0000 | (i << 8), 24, 300 + i % 16);
      add(0, 32'h3200_0001 | (i << 8), 32, 400 + i % 16);
    end
    check_each   = 1'b1;
    token_period = 8;
    add(0, 32'h3200_0000, 16, 500);
    add_cycles = last_cycles;
    note_time("/16 add over 256 /24s with host routes");
    del(0, 32'h3200_0000, 16);
    del_cycles = last_cycles;
    note_time("/16 delete over 256 /24s with host routes");
    add(0, 32'h3201_0000, 24, 501);
    l24_cycles = last_cycles;
    note_time("/24 add that creates a chunk");
    if ((add_cycles > 16000) || (del_cycles > 16000) || (l24_cycles > 16000)) begin
      fail("DR-1 merge over 16,000 cycles");
    end
    add(0, 32'h3200_0500, 24, 502);
    note_time("/24 modify in a dense chunk");
    del(0, 32'h3200_0700, 24);
    note_time("/24 delete in a dense chunk");
    add(0, 32'h3200_8000, 17, 503);
    note_time("/17 add over 128 chunk covers");
    del(0, 32'h3200_8000, 17);
    note_time("/17 delete over 128 chunk covers");
    add(0, 32'h3200_0081, 25, 504);
    note_time("/25 add in a new level-3 chunk");
    add(0, 32'h3200_0001, 32, 505);
    note_time("/32 modify in a level-3 chunk");
    token_period = 1;
    check_each   = 1'b0;
    delete_all(0);
    check_each   = 1'b1;
    token_period = 8;
    check_trie(0, 32'h3200_0000, 16);
    expect_no_blocks("DR-1");
  endtask

  // Short entries committed beside a long one: groups passed, groups not reached, chunks made and removed
  task automatic case_rounds();
    add(0, 32'h4401_0200, 24, 700);
    add(0, 32'h4541_0300, 24, 701);
    add(0, 32'h4600_0000, 16, 702);
    add(0, 32'h4790_0080, 25, 703);

    @(negedge clk);
    submit(0, 1'b0, 32'h4400_0000, 6, 710);
    submit(0, 1'b0, 32'h4790_0000, 16, 711);
    submit(0, 1'b0, 32'h47C1_0500, 24, 712);
    submit(0, 1'b0, 32'h4402_0000, 20, 713);
    submit(0, 1'b1, 32'h4541_0300, 24, 0);
    submit(1, 1'b0, 32'h0B00_0001, 32, 714);
    submit(0, 1'b0, 32'h4660_0000, 12, 715);
    submit(1, 1'b0, 32'h5000_0000, 5, 716);
    fork
      begin
        // Committed after the snapshot, so merged in the next round
        do @(posedge clk); while (!merge_delta_round_start);
        @(negedge clk);
        submit(0, 1'b0, 32'h4790_0100, 24, 717);
        submit(0, 1'b0, 32'h4400_0000, 24, 718);
      end
    join
    wait_all();
    check_trie(0, 32'h4400_0000, 6);
    check_trie(1, 32'h5000_0000, 5);
    check_trie(1, 32'h0B00_0001, 32);

    // A long delete with short changes in its range
    @(negedge clk);
    submit(0, 1'b1, 32'h4400_0000, 6, 0);
    submit(0, 1'b0, 32'h4680_0700, 24, 720);
    submit(0, 1'b1, 32'h4790_0000, 16, 0);
    submit(0, 1'b0, 32'h4401_0210, 28, 721);
    submit(0, 1'b1, 32'h4402_0000, 20, 0);
    submit(1, 1'b1, 32'h5000_0000, 5, 0);
    wait_all();
    check_trie(0, 32'h4400_0000, 6);
    check_trie(1, 32'h5000_0000, 5);
    delete_all(0);
    delete_all(1);
    expect_no_blocks("rounds");
  endtask

  // A long add in progress with a burst of short entries, then short entries at the sustained rate
  task automatic case_progress();
    token_period = 1;
    check_each   = 1'b0;
    for (int i = 0; i < 256; i++) begin
      add(0, 32'h3300_0000 | (i << 8), 24, 300 + i % 16);
      add(0, 32'h3300_0001 | (i << 8), 32, 400 + i % 16);
    end
    check_each   = 1'b1;
    token_period = 8;

    @(negedge clk);
    submit(1, 1'b0, 32'h6000_0000, 3, 800);
    do @(posedge clk); while (!merge_delta_round_start);
    @(negedge clk);
    submit(0, 1'b0, 32'h3300_0000, 17, 801);
    submit(0, 1'b0, 32'h3300_8000, 17, 802);
    submit(0, 1'b0, 32'h3300_0500, 24, 803);
    submit(1, 1'b0, 32'h6001_0000, 24, 804);
    submit(0, 1'b0, 32'h3300_0181, 25, 805);
    submit(1, 1'b0, 32'h6002_0000, 20, 806);
    submit(0, 1'b1, 32'h3300_0700, 24, 0);
    submit(1, 1'b0, 32'h6003_0000, 16, 807);
    for (int n = 0; n < 6; n++) begin
      repeat (4000) @(negedge clk);
      submit(n % 2, 1'b0, (n % 2 == 0) ? (32'h3300_0000 | (n << 9)) : (32'h6004_0000 | (n << 16)), 17 + n, 810 + n);
    end
    wait_all();
    check_trie(0, 32'h3300_0000, 16);
    check_trie(1, 32'h6000_0000, 3);
    token_period = 1;
    check_each   = 1'b0;
    delete_all(0);
    delete_all(1);
    check_each   = 1'b1;
    token_period = 8;
    expect_no_blocks("progress");
  endtask

  task automatic run_cases();
    case_default();
    case_level1();
    case_level2();
    case_dense();
    case_level3();
    case_churn();
    case_short();
    case_short_covers();
    case_random(200, 1'b0);
    case_random(200, 1'b1);
    token_random = 1'b1;
    case_level3();
    case_random(150, 1'b0);
    case_random(150, 1'b1);
    token_random = 1'b0;
    case_dr1();
    case_rounds();
    case_progress();
  endtask
