// =============================================================================
// tb_merge.sv : merge engine unit testbench
// =============================================================================

module tb;
  import chn_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned NUM_VRF        = 2;
  localparam int unsigned WATCHDOG       = 40_000_000;
  localparam int unsigned MERGE_WATCHDOG = 500_000;
  localparam int unsigned CHECK_RANDOM   = 64;
  localparam int unsigned ALLOC_LATENCY  = 4;
`ifdef MERGE_REAL_ALLOC
  localparam int          POOL_WORDS [NUM_POOLS] = '{1024, 1024, 2048, 1024, 1024};
`else
  localparam int          POOL_WORDS [NUM_POOLS] = '{16384, 16384, 32768, 16384, 16384};
`endif
  localparam int          POOL_TOP   [NUM_POOLS] = '{4, 2, 6, 2, 6};
  localparam int          RAM_CYCLE  [NUM_RAMS]  = '{1, 5, 8, 8, 12, 15, 15, 19, 22};

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                       merge_fe_want;
  logic                       fe_merge_grant;
  logic                       delta_merge_valid;
  logic [DELTA_IDX_W-1:0]     delta_merge_idx;
  delta_route_t               delta_merge_route;
  logic                       delta_merge_charged;
  logic                       merge_delta_take;
  logic                       merge_delta_retire;
  logic [DELTA_IDX_W-1:0]     merge_delta_retire_idx;
  logic                       merge_delta_round_start;
  logic                       merge_delta_long_held;
  logic                       delta_merge_round_done;
  ram_req_t [NUM_RAMS-1:0]    merge_ram_req;
  logic     [NUM_RAMS-1:0]    ram_merge_pop;
  ram_rsp_t [NUM_RAMS-1:0]    ram_merge_rsp;
  logic                       merge_alloc_req_valid;
  logic                       alloc_merge_req_ready;
  alloc_req_t                 merge_alloc_req;
  logic                       alloc_merge_rsp_valid;
  logic [POOL_ADDR_W-1:0]     alloc_merge_rsp_addr;
  logic                       alloc_merge_rsp_page;
  logic                       alloc_merge_rsp_lent;
  logic [NUM_POOLS-1:0]       alloc_merge_lent;
  logic                       alloc_merge_quiet;
  logic                       merge_alloc_free_valid;
  logic                       alloc_merge_free_ready;
  free_req_t                  merge_alloc_free;
  logic                       merge_alloc_release_valid;
  logic [VRF_W-1:0]           merge_alloc_release_vrf;
  pool_pages_t                merge_alloc_release_pages;
  logic [NUM_POOLS-1:0]       merge_alloc_credit_valid;
  logic [VRF_W-1:0]           merge_alloc_credit_vrf;
  logic [NUM_POOLS-1:0]       alloc_merge_credit;
  logic                       merge_regs_done;
  logic                       init_done;
  logic                       alloc_init;
  logic                       lookup_init;

  chn_merge #(
    .NUM_VRF   (NUM_VRF),
    .LF1_WORDS (1024),
    .C2_WORDS  (1024),
    .LF2_WORDS (2048),
    .C3_WORDS  (1024),
    .LF3_WORDS (1024)
  ) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done              (init_done),
    .merge_fe_want          (merge_fe_want),
    .fe_merge_grant         (fe_merge_grant),
    .delta_merge_valid      (delta_merge_valid),
    .delta_merge_idx        (delta_merge_idx),
    .delta_merge_route      (delta_merge_route),
    .delta_merge_charged    (delta_merge_charged),
    .merge_delta_take       (merge_delta_take),
    .merge_delta_retire     (merge_delta_retire),
    .merge_delta_retire_idx (merge_delta_retire_idx),
    .merge_delta_round_start(merge_delta_round_start),
    .merge_delta_long_held  (merge_delta_long_held),
    .delta_merge_round_done (delta_merge_round_done),
    .merge_ram_req          (merge_ram_req),
    .ram_merge_pop          (ram_merge_pop),
    .ram_merge_rsp          (ram_merge_rsp),
    .merge_alloc_req_valid  (merge_alloc_req_valid),
    .alloc_merge_req_ready  (alloc_merge_req_ready),
    .merge_alloc_req        (merge_alloc_req),
    .alloc_merge_rsp_valid  (alloc_merge_rsp_valid),
    .alloc_merge_rsp_addr   (alloc_merge_rsp_addr),
    .alloc_merge_rsp_page   (alloc_merge_rsp_page),
    .alloc_merge_rsp_lent   (alloc_merge_rsp_lent),
    .alloc_merge_lent       (alloc_merge_lent),
    .alloc_merge_quiet      (alloc_merge_quiet),
    .merge_alloc_free_valid (merge_alloc_free_valid),
    .alloc_merge_free_ready (alloc_merge_free_ready),
    .merge_alloc_free       (merge_alloc_free),
    .merge_alloc_release_valid (merge_alloc_release_valid),
    .merge_alloc_release_vrf   (merge_alloc_release_vrf),
    .merge_alloc_release_pages (merge_alloc_release_pages),
    .merge_alloc_credit_valid  (merge_alloc_credit_valid),
    .merge_alloc_credit_vrf    (merge_alloc_credit_vrf),
    .alloc_merge_credit        (alloc_merge_credit),
    .merge_regs_done        (merge_regs_done)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    failed++;
    $error("[%0d] %s", cycle, message);
  endfunction

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // ===========================================================================
  // Trie RAM model with token timing
  // ===========================================================================

  logic [RAM_DATA_W-1:0] mem [NUM_RAMS][int];
  int unsigned           token_period;
  int unsigned           token_phase;
  logic [31:0]           token_age;
  ram_rsp_t [NUM_RAMS-1:0] rsp_stage1;
  ram_rsp_t [NUM_RAMS-1:0] model_rsp;
  logic     [NUM_RAMS-1:0] model_pop;

  function automatic logic [RAM_DATA_W-1:0] reset_group_word();
    code_word_t word;
    word          = '0;
    word.codeword = {16'h0, 16'h0, 16'h0, 16'h0001};
    word.offset   = {6'd1, 6'd1, 6'd1, 6'd0};
    word.base     = '0;
    return RAM_DATA_W'(word);
  endfunction

  // Peek a word as a lookup would see it
  function automatic logic [RAM_DATA_W-1:0] peek(input int ram, input int addr, input bit strict = 1'b1);
    if (mem[ram].exists(addr)) begin
      return mem[ram][addr];
    end
    if (ram == RAM_G1) begin
      return reset_group_word();
    end
    if ((ram == RAM_LF1) && (addr == 0)) begin
      return '0;
    end
    if (ram == RAM_DEF) begin
      return '0;
    end
    if (strict) begin
      fail($sformatf("read of unwritten word, RAM %0d address %0d", ram, addr));
    end
    return '0;
  endfunction

  // A token every token_period cycles, or at random gaps when token_random is set
  bit token_random;
  bit token_coin;
  always @(posedge clk) token_coin <= ($urandom % 4) == 0;
  assign fe_merge_grant = merge_fe_want && (token_random ? token_coin : (token_phase == 0));

  always_comb begin
    for (int r = 0; r < NUM_RAMS; r++) begin
      model_pop[r] = token_age[RAM_CYCLE[r]-1] && merge_ram_req[r].valid;
    end
  end

`ifndef MERGE_REAL_LOOKUP
  assign ram_merge_pop = model_pop;
  assign ram_merge_rsp = model_rsp;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_age     <= '0;
      token_phase   <= 0;
      rsp_stage1    <= '0;
      model_rsp     <= '0;
    end else begin
      token_age     <= {token_age[30:0], fe_merge_grant};
      token_phase   <= (token_phase + 1 >= token_period) ? 0 : token_phase + 1;
      model_rsp     <= rsp_stage1;
      for (int r = 0; r < NUM_RAMS; r++) begin
        rsp_stage1[r] <= '0;
        if (ram_merge_pop[r]) begin
          if (merge_ram_req[r].write) begin
            check_write(r, merge_ram_req[r].addr);
            mem[r][merge_ram_req[r].addr] = merge_ram_req[r].wdata;
          end else begin
            rsp_stage1[r].valid <= 1'b1;
            rsp_stage1[r].rdata <= peek(r, merge_ram_req[r].addr);
          end
        end
      end
    end
  end

  `include "tb_merge_pipe.svh"

  `include "tb_merge_alloc.svh"

  `include "tb_merge_ref.svh"

  `include "tb_merge_offer.svh"

  assign init_done = alloc_init && lookup_init;

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic bit check_address(input int vrf, input bit [31:0] addr);
    route_t got;
    int     best;
    probe(vrf, addr);
    got  = trie_lookup(vrf, addr);
    best = lpm(vrf, addr, 1, 32);
    if (best < 0) begin
      if (got.valid) begin
        fail($sformatf("vrf %0d %h: trie hit /%0d nh %0d, table has no route", vrf, addr, got.len, got.nh));
        return 1'b0;
      end
    end else if (!got.valid || (got.len != table_q[vrf][best].len) || (got.nh != table_q[vrf][best].nh)) begin
      fail($sformatf("vrf %0d %h: trie valid %0d /%0d nh %0d, table /%0d nh %0d", vrf, addr, got.valid,
                     got.len, got.nh, table_q[vrf][best].len, table_q[vrf][best].nh));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_trie(input int vrf, input bit [31:0] focus, input int focus_len);
    bit        ok;
    bit [31:0] addr;
    route_t    def;
    int        def_index;
    ok = 1'b1;

    // Boundaries of every route and of the focus block
    for (int i = 0; i < table_q[vrf].size(); i++) begin
      addr = table_q[vrf][i].prefix;
      ok &= check_address(vrf, addr);
      ok &= check_address(vrf, addr - 1);
      addr = addr | ~mask_of(table_q[vrf][i].len);
      ok &= check_address(vrf, addr);
      ok &= check_address(vrf, addr + 1);
      ok &= check_address(vrf, table_q[vrf][i].prefix | ($urandom & ~mask_of(table_q[vrf][i].len)));
    end
    for (int n = 0; n < CHECK_RANDOM; n++) begin
      ok &= check_address(vrf, focus | ($urandom & ~mask_of(focus_len)));
      ok &= check_address(vrf, $urandom);
    end
    ok &= check_address(vrf, focus);
    ok &= check_address(vrf, focus | ~mask_of(focus_len));

    // Structure of every group the focus block touches
    for (int g = 0; g < ((focus_len >= 10) ? 1 : (1 << (10 - focus_len))); g++) begin
      ok &= check_group(vrf, focus[31:22] + g);
    end

    // Default register
    def       = route_t'(peek(RAM_DEF, vrf));
    def_index = find_route(vrf, 32'h0, 0);
    if ((def_index < 0) ? def.valid :
        (!def.valid || (def.len != 0) || (def.nh != table_q[vrf][def_index].nh))) begin
      fail($sformatf("vrf %0d default register %0d/%0d", vrf, def.valid, def.nh));
      ok = 1'b0;
    end
    if (ok) begin
      passed++;
    end
`ifdef MERGE_REAL_LOOKUP
    // Probes must be accepted before the next merge writes anything
    while (probe_queue.size() > 0) @(posedge clk);
`endif
  endtask

  // ===========================================================================
  // Trie and entry together, checked after every write while a merge runs
  // ===========================================================================

  function automatic route_t expected_next(input bit [31:0] addr);
    route_t result;
    int     best;
    result = '0;
    best   = -1;
    foreach (table_next[i]) begin
      if ((((addr ^ table_next[i].prefix) & mask_of(table_next[i].len)) == 0) &&
          ((best < 0) || (table_next[i].len > table_next[best].len))) begin
        best = i;
      end
    end
    if (best >= 0) begin
      result = '{valid: 1'b1, len: LEN_W'(table_next[best].len), nh: NH_W'(table_next[best].nh)};
    end
    return result;
  endfunction

  // The resolve rule applied to the trie as it stands and the entry being merged
  function automatic route_t resolved(input delta_route_t entry, input bit [31:0] addr);
    route_t best;
    best = trie_lookup(entry.vrf, addr);
    if ((((addr ^ entry.prefix) & mask_of(entry.len)) == 0) && (!best.valid || (best.len <= entry.len))) begin
      return entry.del ? entry.fallback : '{valid: 1'b1, len: entry.len, nh: entry.nh};
    end
    if (best.valid) begin
      return best;
    end
    return route_t'(peek(RAM_DEF, entry.vrf));
  endfunction

  function automatic void mid_merge_check(input delta_route_t entry);
    bit [31:0] addr;
    route_t    got;
    route_t    want;
    for (int n = 0; n < 8; n++) begin
      addr = (n < 5) ? (entry.prefix | ($urandom & ~mask_of(entry.len))) :
                       ((entry.prefix & 32'hFFFF_0000) | ($urandom & 32'h0000_FFFF));
      got  = resolved(entry, addr);
      want = expected_next(addr);
      if (got != want) begin
        fail($sformatf("during merge of /%0d, vrf %0d %h resolves to %0d /%0d nh %0d, expected %0d /%0d nh %0d",
                       entry.len, entry.vrf, addr, got.valid, got.len, got.nh, want.valid, want.len, want.nh));
        return;
      end
    end
    mid_checks++;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  longint unsigned  stat_count [5];
  longint unsigned  stat_total [5];
  longint unsigned  stat_max [5];
  localparam string STAT_NAME [5] = '{"/0", "/1 to /9", "/10 to /16", "/17 to /24", "/25 to /32"};
  int unsigned      take_count;
  int unsigned      write_pops;
  int unsigned      retire_count;
  int unsigned      done_count;
  longint unsigned  last_cycles;
  bit               check_each;

  always @(posedge clk) begin
    if (merge_delta_take) take_count++;
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (ram_merge_pop[r] && merge_ram_req[r].write) write_pops++;
    end
    if (merge_delta_retire) retire_count++;
    if (merge_regs_done) done_count++;
  end

  // Every RAM access of an entry is done before it retires
  bit retired;

  always @(posedge clk) begin
    if (rst_n && (retired || merge_delta_retire) && (|ram_merge_pop)) begin
      fail($sformatf("RAM request popped after the step ended, pops %b", ram_merge_pop));
    end
    if (merge_delta_take || u_dut.u_step.resume) begin
      retired = 1'b0;
    end else if (u_dut.u_step.step_end) begin
      retired = 1'b1;
    end
  end

  task automatic merge_entry(input int vrf, input bit del, input bit [31:0] prefix, input int len,
                             input int nh);
    delta_route_t    route;
    int              fb;
    int              index;
    longint unsigned start;
    int unsigned     idx;

    route        = '0;
    route.del    = del;
    route.vrf    = VRF_W'(vrf);
    route.prefix = prefix & mask_of(len);
    route.len    = LEN_W'(len);
    route.nh     = NH_W'(nh);
    if (del) begin
      fb = lpm(vrf, route.prefix, 0, len - 1);
      if (fb >= 0) begin
        route.fallback = '{valid: 1'b1, len: LEN_W'(table_q[vrf][fb].len), nh: NH_W'(table_q[vrf][fb].nh)};
      end
    end
    @(negedge clk);
    idx   = commit_entry(route, !del, 1'b0);
    start = cycle;
    do @(posedge clk); while (!(merge_delta_take && (delta_merge_idx == DELTA_IDX_W'(idx))));
    @(negedge clk);
    // Every write leaves the trie valid together with the entry
    table_next = table_q[vrf];
    index      = find_route(vrf, route.prefix, len);
    if (del) begin
      if (index >= 0) table_next.delete(index);
    end else if (index >= 0) begin
      table_next[index].nh = nh;
    end else begin
      table_next.push_back('{prefix: route.prefix, len: len, nh: nh});
    end
    begin
      automatic int unsigned seen = write_pops;
      forever begin
        @(negedge clk);
        if (merge_delta_retire) break;
        if (cycle - start > MERGE_WATCHDOG) begin
          fail($sformatf("/%0d entry not retired after %0d cycles", len, MERGE_WATCHDOG));
          $display("%0d passed, %0d failed", passed, failed);
          $finish;
        end
        if (check_each && (write_pops != seen)) begin
          seen = write_pops;
          mid_merge_check(route);
        end
      end
    end
    if (merge_delta_retire_idx != DELTA_IDX_W'(idx)) begin
      fail($sformatf("retired index %0d, took %0d", merge_delta_retire_idx, idx));
    end
    flight.delete(idx);
    last_cycles = cycle - start;
    if ((token_period == 8) && !token_random) begin
      automatic int level = (len == 0) ? 0 : (len < 10) ? 1 : (len <= 16) ? 2 : (len <= 24) ? 3 : 4;
      stat_count[level]++;
      stat_total[level] += last_cycles;
      if (last_cycles > stat_max[level]) stat_max[level] = last_cycles;
    end

    index = find_route(vrf, route.prefix, len);
    if (del) begin
      if (index >= 0) table_q[vrf].delete(index);
    end else if (index >= 0) begin
      table_q[vrf][index].nh = nh;
    end else begin
      table_q[vrf].push_back('{prefix: route.prefix, len: len, nh: nh});
    end
    if (check_each) begin
      check_trie(vrf, route.prefix, len);
    end
  endtask

  task automatic add(input int vrf, input bit [31:0] prefix, input int len, input int nh);
    merge_entry(vrf, 1'b0, prefix, len, nh);
  endtask

  task automatic del(input int vrf, input bit [31:0] prefix, input int len);
    merge_entry(vrf, 1'b1, prefix, len, 0);
  endtask

  task automatic delete_all(input int vrf);
    while (table_q[vrf].size() > 0) begin
      automatic int pick = $urandom % table_q[vrf].size();
      del(vrf, table_q[vrf][pick].prefix, table_q[vrf][pick].len);
    end
  endtask

  task automatic settle();
    repeat (RECLAIM_DELAY + 4) @(posedge clk);
  endtask

  task automatic expect_no_blocks(input string name);
    settle();
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (live_blocks(pool) != 0) begin
        fail($sformatf("%s: pool %0d still holds %0d blocks", name, pool, live_blocks(pool)));
        return;
      end
    end
    passed++;
  endtask

  // ===========================================================================
  // Merge time table
  // ===========================================================================

  typedef struct {
    string           name;
    longint unsigned cycles;
    int unsigned     steps;
    longint unsigned step_max;
  } timing_t;

  timing_t timing_q [$];

  // Called right after an entry retires, once the step monitor has seen the retirement
  task automatic note_time(input string name);
    @(posedge clk);
    #0;
    timing_q.push_back('{name: name, cycles: last_cycles, steps: step_long ? step_count : 1,
                         step_max: step_long ? step_max : last_cycles});
  endtask

  function automatic string padded(input string text, input int width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  function automatic void timing_row(input string name, input string cycles, input string steps,
                                     input string step_max);
    $display("  %s %10s %6s %10s", padded(name, 48), cycles, steps, step_max);
  endfunction

  function automatic void print_timing();
    $display("Merge times at one token in 8 cycles, take to retirement:");
    timing_row("entry", "cycles", "steps", "max step");
    foreach (timing_q[i]) begin
      timing_row(timing_q[i].name, $sformatf("%0d", timing_q[i].cycles), $sformatf("%0d", timing_q[i].steps),
                 $sformatf("%0d", timing_q[i].step_max));
    end
    for (int level = 0; level < 5; level++) begin
      if (stat_count[level] != 0) begin
        timing_row($sformatf("%s, mean of %0d", STAT_NAME[level], stat_count[level]),
                   $sformatf("%0d", stat_total[level] / stat_count[level]), "", "");
        timing_row($sformatf("%s, maximum", STAT_NAME[level]), $sformatf("%0d", stat_max[level]), "", "");
      end
    end
    if (round_checks != 0) begin
      timing_row($sformatf("round start to step end, worst of %0d", round_checks), $sformatf("%0d", round_worst),
                 "", "");
    end
    if (retire_checks != 0) begin
      timing_row($sformatf("short entry commit to retire, worst of %0d", retire_checks),
                 $sformatf("%0d", retire_wait_worst), "", "");
    end
  endfunction

  `include "tb_merge_cases.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    token_period      = 8;
    token_random      = 1'b0;
    check_each        = 1'b1;
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      bump[pool] = (pool == POOL_LF1) ? 16 : 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!init_done);
    repeat (4) @(posedge clk);

`ifdef MERGE_REAL_ALLOC
    $display("allocator: chn_alloc");
`else
    $display("allocator: testbench model");
`endif
    run_cases();

    print_timing();

    if ((take_count != retire_count) || (done_count != retire_count)) begin
      fail($sformatf("%0d takes, %0d retires, %0d done pulses", take_count, retire_count, done_count));
    end
    $display("%0d checks of trie and entry during merges", mid_checks);
`ifdef MERGE_REAL_LOOKUP
    repeat (LATENCY + 4) @(posedge clk);
    while (probe_queue.size() + probe_flight.size() > 0) @(posedge clk);
    $display("%0d lookups through the pipeline RTL", probe_count);
`endif
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
