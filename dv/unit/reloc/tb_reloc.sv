// =============================================================================
// tb_reloc.sv : reserve copy-back unit testbench
// =============================================================================

module tb;
  import chn_pkg::*;
  import chn_merge_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam int unsigned RAM_WORDS = 512;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned RUN_TIMEOUT = 20_000;
  localparam int unsigned ALLOC_DELAY_MAX = 5;
  localparam int unsigned NUM_MODES = 3;
  localparam int unsigned TOKEN_GAP = 8;
  localparam int unsigned RANDOM_POP_ODDS = 3;

  localparam pool_e POOL_ORDER[NUM_POOLS] = '{POOL_LF1, POOL_LF2, POOL_LF3, POOL_C2, POOL_C3};

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  longint      cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    failed++;
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    finish();
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                            start;
  reloc_rec_t [  NUM_POOLS-1:0]                    rec;
  logic       [      VRF_W-1:0]                    vrf;
  logic       [  NUM_POOLS-1:0]                    lent;
  logic                                            done;
  logic       [   NUM_RAMS-1:0]                    push_valid;
  ram_req_t   [   NUM_RAMS-1:0]                    push_req;
  logic       [   NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  ram_rsp_t   [   NUM_RAMS-1:0]                    rsp;
  logic                                            barrier;
  logic                                            commit_push;
  logic                                            alloc_valid;
  logic                                            alloc_ready;
  alloc_req_t                                      alloc_req;
  logic                                            alloc_rsp_valid;
  logic       [POOL_ADDR_W-1:0]                    alloc_rsp_addr;
  logic                                            free_valid;
  logic                                            free_ready;
  free_req_t                                       free_req;
  logic                                            busy;

  chn_merge_reloc dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reloc_start           (start),
      .reloc_rec             (rec),
      .reloc_vrf             (vrf),
      .alloc_merge_lent      (lent),
      .reloc_done            (done),
      .reloc_ramq_push_valid (push_valid),
      .reloc_ramq_push_req   (push_req),
      .ramq_seq_count        (queue_count),
      .ram_merge_rsp         (rsp),
      .ramq_seq_barrier      (barrier),
      .ramq_seq_idle         (barrier),
      .reloc_commit_push     (commit_push),
      .reloc_alloc_req_valid (alloc_valid),
      .alloc_merge_req_ready (alloc_ready),
      .reloc_alloc_req       (alloc_req),
      .alloc_merge_rsp_valid (alloc_rsp_valid),
      .alloc_merge_rsp_addr  (alloc_rsp_addr),
      .reloc_alloc_free_valid(free_valid),
      .alloc_merge_free_ready(free_ready),
      .reloc_alloc_free      (free_req),
      .reloc_busy            (busy)
  );

  // ===========================================================================
  // Request queues and trie RAMs
  // ===========================================================================

  typedef struct {
    ram_req_t req;
    bit       commit;
    pool_e    pool;
  } entry_t;

  entry_t                      queue        [ NUM_RAMS] [        $];
  logic       [RAM_DATA_W-1:0] mem          [ NUM_RAMS] [RAM_WORDS];
  logic       [RAM_DATA_W-1:0] expected     [ NUM_RAMS] [RAM_WORDS];
  ram_rsp_t   [  NUM_RAMS-1:0] rsp_stage;
  int                          mode;
  pool_e                       current_pool;

  // Order of the pool events, in cycles
  longint                      alloc_at     [NUM_POOLS];
  longint                      free_at      [NUM_POOLS];
  longint                      copy_pop_last[NUM_POOLS];
  longint                      commit_first [NUM_POOLS];
  longint                      commit_last  [NUM_POOLS];
  int                          copy_writes  [NUM_POOLS];
  int                          commits      [NUM_POOLS];
  int                          overflows;
  alloc_req_t                  alloc_seen   [        $];
  free_req_t                   free_seen    [        $];

  always_comb begin
    barrier = 1'b1;
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (queue_count[r] != '0) begin
        barrier = 1'b0;
      end
    end
  end

  function automatic bit pop_now(input int r);
    case (mode)
      0:       return 1'b1;
      1:       return (cycle % TOKEN_GAP) == 0;
      default: return ($urandom_range(RANDOM_POP_ODDS - 1) == 0);
    endcase
  endfunction

  always @(posedge clk) begin
    ram_rsp_t [NUM_RAMS-1:0] rsp_next;
    rsp_next = '0;

    // Pops, one token at each RAM
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (rst_n && (queue[r].size() > 0) && pop_now(r)) begin
        entry_t entry;
        entry = queue[r].pop_front();
        if (entry.req.write) begin
          mem[r][entry.req.addr] = entry.req.wdata;
          if (entry.commit) begin
            commit_last[entry.pool] = cycle;
          end else begin
            copy_pop_last[entry.pool] = cycle;
            copy_writes[entry.pool]++;
          end
        end else begin
          rsp_next[r].valid = 1'b1;
          rsp_next[r].rdata = mem[r][entry.req.addr];
        end
      end
    end

    // Pushes
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (rst_n && push_valid[r]) begin
        if (queue[r].size() >= QUEUE_DEPTH) begin
          overflows++;
        end else begin
          queue[r].push_back('{req: push_req[r], commit: commit_push, pool: current_pool});
        end
        if (commit_push) begin
          if (commits[current_pool] == 0) begin
            commit_first[current_pool] = cycle;
          end
          commits[current_pool]++;
        end
      end
    end

    for (int r = 0; r < NUM_RAMS; r++) begin
      queue_count[r] <= QUEUE_COUNT_W'(queue[r].size());
    end
    rsp_stage <= rsp_next;
    rsp       <= rsp_stage;
  end

  // ===========================================================================
  // Allocator model
  // ===========================================================================

  int unsigned                 new_addr         [NUM_POOLS];
  logic                        alloc_pending;
  int unsigned                 alloc_delay;
  pool_e                       alloc_pool;
  logic                        alloc_same_cycle;
  logic        [NUM_POOLS-1:0] drop_on_free;

  assign alloc_rsp_valid = (alloc_pending && (alloc_delay == 0)) ||
                           (alloc_valid && alloc_ready && !alloc_pending && alloc_same_cycle);

  always_comb begin
    alloc_rsp_addr = POOL_ADDR_W'(new_addr[alloc_pending?alloc_pool : alloc_req.pool]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready      <= 1'b0;
      alloc_pending    <= 1'b0;
      alloc_delay      <= 0;
      alloc_pool       <= POOL_LF1;
      alloc_same_cycle <= 1'b0;
      free_ready       <= 1'b0;
    end else begin
      alloc_ready      <= $urandom_range(1);
      alloc_same_cycle <= $urandom_range(1);
      free_ready       <= $urandom_range(1);

      if (alloc_valid && alloc_ready && !alloc_pending) begin
        alloc_seen.push_back(alloc_req);
        if (alloc_same_cycle) begin
          current_pool = alloc_req.pool;
          alloc_at[alloc_req.pool] = cycle;
        end else begin
          alloc_pending <= 1'b1;
          alloc_delay   <= $urandom_range(ALLOC_DELAY_MAX);
          alloc_pool    <= alloc_req.pool;
        end
      end
      if (alloc_pending) begin
        if (alloc_delay == 0) begin
          alloc_pending <= 1'b0;
          current_pool = alloc_pool;
          alloc_at[alloc_pool] = cycle;
        end else begin
          alloc_delay <= alloc_delay - 1;
        end
      end

      // A reserve may come home on its own while earlier pools are copied back
      if (free_valid && free_ready) begin
        free_seen.push_back(free_req);
        free_at[free_req.pool] = cycle;
        lent <= lent & ~drop_on_free;
        drop_on_free <= '0;
      end
    end
  end

  // ===========================================================================
  // Word builders
  // ===========================================================================

  function automatic logic [RAM_DATA_W-1:0] random_word();
    return RAM_DATA_W'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic logic [RAM_DATA_W-1:0] code_at(input int base);
    code_word_t word;
    word      = code_word_t'(random_word());
    word.base = POOL_ADDR_W'(base);
    return RAM_DATA_W'(word);
  endfunction

  function automatic logic [RAM_DATA_W-1:0] sparse_at(input int base);
    sparse_word_t word;
    word      = sparse_word_t'(random_word());
    word.base = POOL_ADDR_W'(base);
    return RAM_DATA_W'(word);
  endfunction

  function automatic logic [RAM_DATA_W-1:0] pointer_at(input int lane, input bit dense, input int chunk);
    logic       [RAM_DATA_W-1:0] word;
    leaf_word_t                  leaves;
    word                  = random_word();
    leaves                = leaf_word_t'(word[LEAF_WORD_W-1:0]);
    leaves[lane].kind     = dense ? LEAF_DENSE_PTR : LEAF_SPARSE_PTR;
    leaves[lane].data     = PTR_W'(chunk);
    word[LEAF_WORD_W-1:0] = leaves;
    return word;
  endfunction

  function automatic reloc_rec_t record(input pool_e pool, input int addr, input int size_class, input int words,
                                        input ram_e ref_ram, input int ref_addr, input int ref_lane,
                                        input bit ref_dense);
    reloc_rec_t value;
    value.valid      = 1'b1;
    value.pool       = pool;
    value.addr       = POOL_ADDR_W'(addr);
    value.size_class = CLASS_W'(size_class);
    value.words      = POS_COUNT_W'(words);
    value.ref_ram    = ref_ram;
    value.ref_addr   = POOL_ADDR_W'(ref_addr);
    value.ref_lane   = 2'(ref_lane);
    value.ref_dense  = ref_dense;
    return value;
  endfunction

  function automatic ram_e block_ram(input pool_e pool);
    case (pool)
      POOL_LF1: return RAM_LF1;
      POOL_C2:  return RAM_C2;
      POOL_LF2: return RAM_LF2;
      POOL_C3:  return RAM_C3;
      default:  return RAM_LF3;
    endcase
  endfunction

  function automatic bit chunk_pool(input pool_e pool);
    return (pool == POOL_C2) || (pool == POOL_C3);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Copy, then point the referrer at the copy, leaf pools before chunk pools
  function automatic void model_relocate(input logic [NUM_POOLS-1:0] relocate);
    bit moved[NUM_POOLS];
    for (int p = 0; p < NUM_POOLS; p++) begin
      moved[p] = 1'b0;
    end
    for (int order = 0; order < NUM_POOLS; order++) begin
      pool_e      pool;
      reloc_rec_t entry;
      int         ref_addr;
      int         shift;
      pool  = POOL_ORDER[order];
      entry = rec[pool];
      if (!relocate[pool]) begin
        continue;
      end
      shift = int'(new_addr[pool]) - int'(entry.addr);

      for (int word = 0; word < entry.words; word++) begin
        expected[block_ram(pool)][new_addr[pool]+word] = expected[block_ram(pool)][entry.addr+word];
      end
      if (chunk_pool(pool)) begin
        ram_e cover_ram;
        cover_ram = (pool == POOL_C2) ? RAM_COV2 : RAM_COV3;
        expected[cover_ram][new_addr[pool]] = expected[cover_ram][entry.addr];
      end

      ref_addr = entry.ref_addr;
      if (chunk_pool(pool)) begin
        pool_e parent;
        parent = (entry.ref_ram == RAM_LF1) ? POOL_LF1 : POOL_LF2;
        if (moved[parent] && (ref_addr >= rec[parent].addr) && (ref_addr < rec[parent].addr + rec[parent].words)) begin
          ref_addr = ref_addr - rec[parent].addr + new_addr[parent];
        end
      end

      if (pool == POOL_LF1) begin
        code_word_t word;
        word = code_word_t'(expected[RAM_G1][ref_addr]);
        word.base = POOL_ADDR_W'(new_addr[pool]);
        expected[RAM_G1][ref_addr] = RAM_DATA_W'(word);
      end else if (!chunk_pool(pool)) begin
        for (int word_index = 0; word_index < (entry.ref_dense ? DENSE_WORDS : 1); word_index++) begin
          if (entry.ref_dense) begin
            code_word_t word;
            word = code_word_t'(expected[entry.ref_ram][ref_addr+word_index]);
            word.base = POOL_ADDR_W'(int'(word.base) + shift);
            expected[entry.ref_ram][ref_addr+word_index] = RAM_DATA_W'(word);
          end else begin
            sparse_word_t word;
            word = sparse_word_t'(expected[entry.ref_ram][ref_addr]);
            word.base = POOL_ADDR_W'(int'(word.base) + shift);
            expected[entry.ref_ram][ref_addr] = RAM_DATA_W'(word);
          end
        end
      end else begin
        leaf_word_t leaves;
        leaves = leaf_word_t'(expected[entry.ref_ram][ref_addr][LEAF_WORD_W-1:0]);
        leaves[entry.ref_lane].data = PTR_W'(new_addr[pool]);
        expected[entry.ref_ram][ref_addr][LEAF_WORD_W-1:0] = leaves;
      end
      moved[pool] = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  int unsigned case_cycles[string][NUM_MODES];

  task automatic clear_case();
    rec          = '0;
    lent         = '0;
    drop_on_free = '0;
    vrf          = VRF_W'($urandom_range(MAX_VRF - 1));
    for (int r = 0; r < NUM_RAMS; r++) begin
      for (int word = 0; word < RAM_WORDS; word++) begin
        mem[r][word] = random_word();
      end
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      new_addr[p]      = 0;
      alloc_at[p]      = -1;
      free_at[p]       = -1;
      copy_pop_last[p] = -1;
      commit_first[p]  = -1;
      commit_last[p]   = -1;
      copy_writes[p]   = 0;
      commits[p]       = 0;
    end
    overflows = 0;
    alloc_seen.delete();
    free_seen.delete();
  endtask

  // Start, wait for done, then compare the RAMs and the allocator traffic with the model
  task automatic run_case(input string name, input logic [NUM_POOLS-1:0] relocate);
    longint started;
    int     done_pulses;
    int     mismatches;
    int     expect_alloc;
    pool_e  previous;
    bit     have_previous;

    for (int r = 0; r < NUM_RAMS; r++) begin
      for (int word = 0; word < RAM_WORDS; word++) begin
        expected[r][word] = mem[r][word];
      end
    end
    model_relocate(relocate);

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    started = cycle;
    done_pulses = 0;
    while (!done && (cycle - started < RUN_TIMEOUT)) begin
      @(posedge clk);
    end
    check(done === 1'b1, $sformatf("%s mode %0d: done within %0d cycles", name, mode, RUN_TIMEOUT));
    case_cycles[name][mode] = int'(cycle - started);
    while (done) begin
      done_pulses++;
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    check(done_pulses == 1, $sformatf("%s mode %0d: one done pulse, saw %0d", name, mode, done_pulses));
    check(!busy, $sformatf("%s mode %0d: idle after done", name, mode));
    check(overflows == 0, $sformatf("%s mode %0d: no push into a full queue, saw %0d", name, mode, overflows));
    check(barrier, $sformatf("%s mode %0d: queues empty after done", name, mode));

    mismatches = 0;
    for (int r = 0; r < NUM_RAMS; r++) begin
      ram_e ram;
      ram = ram_e'(r);
      for (int word = 0; word < RAM_WORDS; word++) begin
        if (mem[r][word] !== expected[r][word]) begin
          if (mismatches < 8) begin
            $display("  %s mode %0d: RAM %s word 0x%0h is 0x%0h, expected 0x%0h", name, mode, ram.name(), word,
                     mem[r][word], expected[r][word]);
          end
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("%s mode %0d: RAM contents, %0d words differ", name, mode, mismatches));

    // Allocator requests and frees, in pool order
    expect_alloc  = 0;
    have_previous = 1'b0;
    for (int order = 0; order < NUM_POOLS; order++) begin
      pool_e pool;
      pool = POOL_ORDER[order];
      if (!relocate[pool]) begin
        continue;
      end
      if (expect_alloc < alloc_seen.size()) begin
        check(alloc_seen[expect_alloc] == alloc_req_t
'{vrf: vrf, pool: pool, size_class: rec[pool].size_class, mode: ALLOC_OWN}, $sformatf(
              "%s mode %0d: request %0d is %p", name, mode, expect_alloc, alloc_seen[expect_alloc]));
      end
      if (expect_alloc < free_seen.size()) begin
        check(free_seen[expect_alloc] == free_req_t
'{vrf: vrf, pool: pool, size_class: rec[pool].size_class, addr: rec[pool].addr}, $sformatf(
              "%s mode %0d: free %0d is %p", name, mode, expect_alloc, free_seen[expect_alloc]));
      end
      expect_alloc++;

      check(copy_writes[pool] == rec[pool].words + (chunk_pool(pool) ? 1 : 0), $sformatf(
            "%s mode %0d: %s copy writes %0d", name, mode, pool.name(), copy_writes[pool]));
      check(commits[pool] == ((!chunk_pool(pool) && (pool != POOL_LF1) && rec[pool].ref_dense) ? DENSE_WORDS : 1),
            $sformatf("%s mode %0d: %s commits %0d", name, mode, pool.name(), commits[pool]));
      check((copy_pop_last[pool] < commit_first[pool]) && (commit_last[pool] < free_at[pool]), $sformatf(
            "%s mode %0d: %s copy %0d, commit %0d to %0d, free %0d",
            name,
            mode,
            pool.name(),
            copy_pop_last[pool],
            commit_first[pool],
            commit_last[pool],
            free_at[pool]
            ));
      check(alloc_at[pool] < copy_pop_last[pool], $sformatf(
            "%s mode %0d: %s copy after its request", name, mode, pool.name()));
      if (have_previous) begin
        check(free_at[previous] < alloc_at[pool], $sformatf(
              "%s mode %0d: %s freed before %s is requested", name, mode, previous.name(), pool.name()));
      end
      previous      = pool;
      have_previous = 1'b1;
    end
    check(alloc_seen.size() == expect_alloc, $sformatf(
          "%s mode %0d: %0d requests, expected %0d", name, mode, alloc_seen.size(), expect_alloc));
    check(free_seen.size() == expect_alloc, $sformatf(
          "%s mode %0d: %0d frees, expected %0d", name, mode, free_seen.size(), expect_alloc));
  endtask

  // Level-1 segment, referred to by its group word
  task automatic case_group();
    clear_case();
    rec[POOL_LF1]      = record(POOL_LF1, 'h40, 2, 3, RAM_G1, 'h15, 0, 1'b0);
    mem[RAM_G1]['h15]  = code_at('h40);
    new_addr[POOL_LF1] = 'h88;
    lent               = 5'b00001;
    run_case("group word", 5'b00001);
  endtask

  // Level-2 segment under a sparse chunk
  task automatic case_sparse();
    clear_case();
    rec[POOL_LF2]      = record(POOL_LF2, 'h100, 1, 2, RAM_C2, 'h30, 0, 1'b0);
    mem[RAM_C2]['h30]  = sparse_at('h100);
    new_addr[POOL_LF2] = 'h1c4;
    lent[POOL_LF2]     = 1'b1;
    run_case("sparse chunk", lent);
  endtask

  // Level-3 segment under a dense chunk, moved down
  task automatic case_dense();
    clear_case();
    rec[POOL_LF3] = record(POOL_LF3, 'h90, 4, 10, RAM_C3, 'h44, 0, 1'b1);
    mem[RAM_C3]['h44] = code_at('h90);
    mem[RAM_C3]['h45] = code_at('h91);
    mem[RAM_C3]['h46] = code_at('h93);
    mem[RAM_C3]['h47] = code_at('h96);
    new_addr[POOL_LF3] = 'h10;
    lent[POOL_LF3] = 1'b1;
    run_case("dense chunk", lent);
  endtask

  // Level-2 chunk and its cover, referred to by a level-1 leaf
  task automatic case_parent_l1();
    clear_case();
    rec[POOL_C2]       = record(POOL_C2, 'h50, 2, 4, RAM_LF1, 'h33, 2, 1'b0);
    mem[RAM_LF1]['h33] = pointer_at(2, 1'b1, 'h50);
    new_addr[POOL_C2]  = 'h74;
    lent[POOL_C2]      = 1'b1;
    run_case("level-1 parent leaf", lent);
  endtask

  // Level-3 chunk, referred to by a level-2 leaf
  task automatic case_parent_l2();
    clear_case();
    rec[POOL_C3]       = record(POOL_C3, 'h21, 0, 1, RAM_LF2, 'h12, 0, 1'b0);
    mem[RAM_LF2]['h12] = pointer_at(0, 1'b0, 'h21);
    new_addr[POOL_C3]  = 'h1f;
    lent[POOL_C3]      = 1'b1;
    run_case("level-2 parent leaf", lent);
  endtask

  // Every pool lent along one path, each referrer inside a block that moves too
  task automatic case_path();
    code_word_t   group_word;
    leaf_word_t   level1_word;
    code_word_t   chunk2_word;
    leaf_word_t   level2_word;
    sparse_word_t chunk3_word;
    clear_case();
    rec[POOL_LF1] = record(POOL_LF1, 'h60, 3, 5, RAM_G1, 'h7, 0, 1'b0);
    rec[POOL_C2] = record(POOL_C2, 'h8, 2, 4, RAM_LF1, 'h62, 1, 1'b0);
    rec[POOL_LF2] = record(POOL_LF2, 'h140, 5, 20, RAM_C2, 'h8, 0, 1'b1);
    rec[POOL_C3] = record(POOL_C3, 'h30, 0, 1, RAM_LF2, 'h147, 3, 1'b0);
    rec[POOL_LF3] = record(POOL_LF3, 'h88, 1, 2, RAM_C3, 'h30, 0, 1'b0);
    mem[RAM_G1]['h7] = code_at('h60);
    mem[RAM_LF1]['h62] = pointer_at(1, 1'b1, 'h8);
    for (int word = 0; word < DENSE_WORDS; word++) begin
      mem[RAM_C2]['h8+word] = code_at('h140 + 3 * word);
    end
    mem[RAM_LF2]['h147] = pointer_at(3, 1'b0, 'h30);
    mem[RAM_C3]['h30] = sparse_at('h88);
    new_addr[POOL_LF1] = 'h30;
    new_addr[POOL_C2] = 'h40;
    new_addr[POOL_LF2] = 'h80;
    new_addr[POOL_C3] = 'h2;
    new_addr[POOL_LF3] = 'h180;
    lent = '1;
    run_case("whole path", '1);
    group_word  = code_word_t'(mem[RAM_G1]['h7]);
    level1_word = leaf_word_t'(mem[RAM_LF1]['h32][LEAF_WORD_W-1:0]);
    chunk2_word = code_word_t'(mem[RAM_C2]['h43]);
    level2_word = leaf_word_t'(mem[RAM_LF2]['h87][LEAF_WORD_W-1:0]);
    chunk3_word = sparse_word_t'(mem[RAM_C3]['h2]);
    check(group_word.base == 'h30, "whole path: group word reaches the new segment");
    check(level1_word[1].data == 'h40, "whole path: moved level-1 leaf reaches the new chunk");
    check(chunk2_word.base == 'h80 + 9, "whole path: new level-2 chunk reaches the new segment");
    check(level2_word[3].data == 'h2, "whole path: moved level-2 leaf reaches the new chunk");
    check(chunk3_word.base == 'h180, "whole path: new level-3 chunk reaches the new segment");
  endtask

  // Top-class blocks in every pool, dense referrers, the longest return
  task automatic case_largest();
    clear_case();
    rec[POOL_LF1] = record(POOL_LF1, 'h100, 4, 16, RAM_G1, 'h1, 0, 1'b0);
    rec[POOL_C2] = record(POOL_C2, 'h20, 2, 4, RAM_LF1, 'h10f, 3, 1'b0);
    rec[POOL_LF2] = record(POOL_LF2, 'h100, 6, 64, RAM_C2, 'h20, 0, 1'b1);
    rec[POOL_C3] = record(POOL_C3, 'h80, 2, 4, RAM_LF2, 'h13f, 0, 1'b0);
    rec[POOL_LF3] = record(POOL_LF3, 'h40, 6, 64, RAM_C3, 'h80, 0, 1'b1);
    mem[RAM_G1]['h1] = code_at('h100);
    mem[RAM_LF1]['h10f] = pointer_at(3, 1'b1, 'h20);
    mem[RAM_LF2]['h13f] = pointer_at(0, 1'b1, 'h80);
    for (int word = 0; word < DENSE_WORDS; word++) begin
      mem[RAM_C2]['h20+word] = code_at('h100 + 16 * word);
      mem[RAM_C3]['h80+word] = code_at('h40 + 16 * word);
    end
    new_addr[POOL_LF1] = 'h40;
    new_addr[POOL_C2] = 'h60;
    new_addr[POOL_LF2] = 'h0;
    new_addr[POOL_C3] = 'h10;
    new_addr[POOL_LF3] = 'h100;
    lent = '1;
    run_case("largest blocks", '1);
  endtask

  // Pools without a record, or whose reserve is home, are left alone
  task automatic case_skip();
    clear_case();
    rec[POOL_LF1] = record(POOL_LF1, 'h20, 1, 2, RAM_G1, 'h3, 0, 1'b0);
    rec[POOL_LF2] = record(POOL_LF2, 'h40, 2, 4, RAM_C2, 'h9, 0, 1'b0);
    rec[POOL_C3] = record(POOL_C3, 'h11, 0, 1, RAM_LF2, 'h5, 1, 1'b0);
    mem[RAM_C2]['h9] = sparse_at('h40);
    new_addr[POOL_LF2] = 'h60;
    new_addr[POOL_C3] = 'h13;
    lent[POOL_LF2] = 1'b1;
    lent[POOL_C2] = 1'b1;
    lent[POOL_C3] = 1'b1;
    drop_on_free[POOL_C3] = 1'b1;
    run_case("skipped pools", 5'b00100);
  endtask

  task automatic case_none();
    clear_case();
    rec[POOL_LF1] = record(POOL_LF1, 'h20, 1, 2, RAM_G1, 'h3, 0, 1'b0);
    rec[POOL_C2]  = record(POOL_C2, 'h4, 0, 1, RAM_LF1, 'h21, 0, 1'b0);
    run_case("nothing lent", '0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    start = 1'b0;
    rec = '0;
    vrf = '0;
    lent = '0;
    mode = 0;
    current_pool = POOL_LF1;
    drop_on_free = '0;
    for (int r = 0; r < NUM_RAMS; r++) begin
      queue_count[r] = '0;
    end
    rsp_stage = '0;
    rsp       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int run_mode = 0; run_mode < NUM_MODES; run_mode++) begin
      mode = run_mode;
      case_group();
      case_sparse();
      case_dense();
      case_parent_l1();
      case_parent_l2();
      case_path();
      case_largest();
      case_skip();
      case_none();
    end

    $display("Copy-back time in cycles, start to done (token every cycle, one in %0d, random pops):", TOKEN_GAP);
    foreach (case_cycles[name]) begin
      string label;
      label = name;
      while (label.len() < 22) begin
        label = {label, " "};
      end
      $display("  %s %6d %6d %6d", label, case_cycles[name][0], case_cycles[name][1], case_cycles[name][2]);
    end
    finish();
  end

endmodule
