// =============================================================================
// tb_lpm6_merge.sv : IPv6 merge engine unit testbench
// =============================================================================

module tb;
  import chn_pkg::*;
  import chn_lpm6_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned NUM_VRF = 2;
  localparam int unsigned MERGE_WATCHDOG = 400_000;
  localparam int unsigned ALLOC_LATENCY = 3;
  localparam int unsigned RANDOM_OPS = 150;
  localparam int unsigned RANDOM_PROBES = 24;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                               merge_fe_want;
  logic                               fe_merge_grant;
  logic                               delta_merge_valid;
  logic            [ DELTA_IDX_W-1:0] delta_merge_idx;
  l6_delta_route_t                    delta_merge_route;
  logic                               delta_merge_charged;
  logic                               merge_delta_take;
  logic                               merge_delta_retire;
  logic            [ DELTA_IDX_W-1:0] merge_delta_retire_idx;
  logic                               merge_delta_round_start;
  logic                               merge_delta_long_held;
  logic                               round_done = 1'b1;
  l6_ram_req_t     [ L6_NUM_RAMS-1:0] merge_ram_req;
  logic            [ L6_NUM_RAMS-1:0] ram_merge_pop;
  l6_ram_rsp_t     [ L6_NUM_RAMS-1:0] ram_merge_rsp;
  logic                               merge_alloc_req_valid;
  logic                               alloc_merge_req_ready;
  l6_alloc_req_t                      merge_alloc_req;
  logic                               alloc_merge_rsp_valid;
  logic                               alloc_merge_rsp_page;
  logic                               alloc_merge_rsp_lent;
  logic            [L6_NUM_POOLS-1:0] alloc_merge_lent;
  logic                               alloc_merge_quiet;
  logic            [L6_NUM_POOLS-1:0] alloc_merge_credit;
  logic            [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr;
  logic                               merge_alloc_free_valid;
  l6_free_req_t                       merge_alloc_free;
  logic                               merge_alloc_release_valid;
  logic            [       VRF_W-1:0] merge_alloc_release_vrf;
  l6_pool_pages_t                     merge_alloc_release_pages;
  logic            [L6_NUM_POOLS-1:0] merge_alloc_credit_valid;
  logic            [       VRF_W-1:0] merge_alloc_credit_vrf;
  logic                               merge_regs_done;
  logic                               merge_regs_route_valid;
  logic            [       VRF_W-1:0] merge_regs_route_vrf;
  logic                               merge_regs_route_add;

  chn_lpm6_merge #(
      .NUM_VRF   (NUM_VRF),
      .POOL_SHIFT(4)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (1'b1),
      .merge_fe_want            (merge_fe_want),
      .fe_merge_grant           (fe_merge_grant),
      .delta_merge_valid        (delta_merge_valid),
      .delta_merge_idx          (delta_merge_idx),
      .delta_merge_route        (delta_merge_route),
      .delta_merge_charged      (delta_merge_charged),
      .merge_delta_take         (merge_delta_take),
      .merge_delta_retire       (merge_delta_retire),
      .merge_delta_retire_idx   (merge_delta_retire_idx),
      .merge_delta_round_start  (merge_delta_round_start),
      .merge_delta_long_held    (merge_delta_long_held),
      .delta_merge_round_done   (round_done),
      .merge_ram_req            (merge_ram_req),
      .ram_merge_pop            (ram_merge_pop),
      .ram_merge_rsp            (ram_merge_rsp),
      .merge_alloc_req_valid    (merge_alloc_req_valid),
      .alloc_merge_req_ready    (alloc_merge_req_ready),
      .merge_alloc_req          (merge_alloc_req),
      .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .alloc_merge_rsp_page     (alloc_merge_rsp_page),
      .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
      .alloc_merge_lent         (alloc_merge_lent),
      .alloc_merge_quiet        (alloc_merge_quiet),
      .alloc_merge_credit       (alloc_merge_credit),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (1'b1),
      .merge_alloc_free         (merge_alloc_free),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .merge_regs_done          (merge_regs_done),
      .merge_regs_route_valid   (merge_regs_route_valid),
      .merge_regs_route_vrf     (merge_regs_route_vrf),
      .merge_regs_route_add     (merge_regs_route_add)
  );

  // ===========================================================================
  // Trie RAMs and merge tokens
  // ===========================================================================

  bit          [L6_RAM_DATA_W-1:0] mem             [L6_NUM_RAMS] [int unsigned];
  int unsigned                     now = 0;
  int unsigned                     token_issue     [          $];
  int unsigned                     token_gap = 8;
  int unsigned                     token_wait = 0;
  int unsigned                     token_count = 0;
  int                              errors = 0;

  // Cycle after acceptance at which a token reaches each RAM
  function automatic int unsigned ram_cycle(input int unsigned ram);
    int unsigned stage;
    if (ram == L6_RAM_G1) return 1;
    if (ram == L6_RAM_LF1) return 5;
    if (ram == L6_RAM_DEF) return L6_CYC_RESOLVE;
    stage = (ram + 4) / 3;
    return (((ram + 4) % 3) == 2) ? 12 + 7 * (stage - 2) : 8 + 7 * (stage - 2);
  endfunction

  function automatic bit [L6_RAM_DATA_W-1:0] read_ram(input int unsigned ram, input int unsigned addr);
    return mem[ram].exists(addr) ? mem[ram][addr] : '0;
  endfunction

  // Every write with the cycle a token performed it, so a lookup accepted in
  // any past cycle can be replayed against the words it would have read
  typedef struct {
    int unsigned            cycle;
    bit [L6_RAM_DATA_W-1:0] value;
  } version_t;

  version_t history[longint][$];

  function automatic longint history_key(input int unsigned ram, input int unsigned addr);
    return (longint'(ram) << 32) | longint'(addr);
  endfunction

  function automatic bit [L6_RAM_DATA_W-1:0] read_at(input int unsigned ram, input int unsigned addr, input int accept);
    longint key;
    int unsigned seen;
    if (accept < 0) return read_ram(ram, addr);
    key  = history_key(ram, addr);
    seen = accept + ram_cycle(ram);
    if (!history.exists(key)) return read_ram(ram, addr);
    for (int i = history[key].size() - 1; i >= 0; i--) begin
      if (history[key][i].cycle < seen) return history[key][i].value;
    end
    return '0;
  endfunction

  // Pops are decided mid-cycle, from the queue heads the design shows
  always @(negedge clk) begin
    ram_merge_pop = '0;
    foreach (token_issue[i]) begin
      for (int unsigned r = 0; r < L6_NUM_RAMS; r++) begin
        if ((now - token_issue[i] == ram_cycle(r)) && merge_ram_req[r].valid) begin
          ram_merge_pop[r] = 1'b1;
        end
      end
    end
  end

  // Inputs of the engine change at the falling edge or by nonblocking
  // assignment (token_wait, alloc_busy). A blocking update at the rising edge
  // would race with the engine's flops, which could then see either value.
  // The models answer the engine only out of reset, because its outputs are
  // those of its start state until the first edge under reset.
  assign fe_merge_grant = rst_n && merge_fe_want && (token_wait == 0);

  typedef struct {
    int unsigned            due;
    int unsigned            ram;
    bit [L6_RAM_DATA_W-1:0] data;
  } response_t;

  response_t responses[$];

  always @(posedge clk) begin
    for (int unsigned r = 0; r < L6_NUM_RAMS; r++) begin
      if (ram_merge_pop[r]) begin
        if (merge_ram_req[r].write) begin
          if (!history.exists(history_key(r, merge_ram_req[r].addr))) begin
            history[history_key(r, merge_ram_req[r].addr)].push_back('{cycle: 0, value: read_ram(r, merge_ram_req[r].addr)});
          end
          history[history_key(r, merge_ram_req[r].addr)].push_back('{cycle: now, value: merge_ram_req[r].wdata});
          mem[r][merge_ram_req[r].addr] = merge_ram_req[r].wdata;
        end else begin
          responses.push_back('{due: now + 2, ram: r, data: read_ram(r, merge_ram_req[r].addr)});
        end
      end
    end
    ram_merge_rsp <= '0;
    for (int i = responses.size() - 1; i >= 0; i--) begin
      if (responses[i].due == now + 1) begin
        ram_merge_rsp[responses[i].ram] <= '{valid: 1'b1, rdata: responses[i].data};
        responses.delete(i);
      end
    end
    if (fe_merge_grant) begin
      token_issue.push_back(now + 1);
      token_count++;
      token_wait <= token_gap - 1;
    end else if (token_wait != 0) begin
      token_wait <= token_wait - 1;
    end
    while ((token_issue.size() != 0) && (now > token_issue[0] + L6_CYC_RESOLVE + 2)) begin
      void'(token_issue.pop_front());
    end
    now++;
  end

  // ===========================================================================
  // Allocator model
  // ===========================================================================

  int unsigned alloc_next     [L6_NUM_POOLS];
  bit          freed          [L6_NUM_POOLS] [int unsigned];
  int unsigned alloc_due = 0;
  bit          alloc_busy = 0;
  int unsigned alloc_addr;

  // Freed blocks are handed out again once the reclaim delay has passed, so a
  // block freed while still reachable is overwritten
  typedef struct {
    int unsigned addr;
    int unsigned size_class;
    int unsigned cycle;
  } free_block_t;

  free_block_t free_list[L6_NUM_POOLS][$];
  bit          reused;
  int unsigned reuses = 0;

  // Blocks handed out and not yet freed
  typedef struct {
    int vrf;
    int size_class;
  } held_block_t;

  held_block_t held[L6_NUM_POOLS][int unsigned];

  assign alloc_merge_req_ready = !alloc_busy;

  // Hold pages of each entry as the allocator model counts them: a block that
  // opens a page under ALLOC_HOLD takes one, a credit gives one back. Pages
  // are booked to the entry the engine is running.
  int             hold_of   [256][L6_NUM_POOLS];
  bit             charged_of[256];
  bit [VRF_W-1:0] vrf_of    [256];
  bit             long_held = 0;
  int             long_idx = 0;
  l6_pool_pages_t long_first;
  int unsigned    passes = 0;
  int unsigned    long_credits = 0;
  // Set while a long add is merged with short entries in its rounds: every
  // allocation under ALLOC_HOLD then takes a hold page, as when the VRF's own
  // pages are full, and credits go only to deletes, so the long add's used
  // pages stay open for the hold that short adds pass on
  bit             credits_to_deletes = 0;
  bit alloc_page;

  // Reserve pages. While squeeze is set every ALLOC_RESERVE request is placed
  // in its pool's reserve page, as when the VRF's own pages are full. Frees
  // come home after the reclaim delay, and a lent page comes home either when
  // its block is freed or, at random, once the step's frees are home, as when
  // the replaced blocks left a whole page.
  bit                squeeze = 0;
  bit                home_random = 0;
  bit                alloc_lent;
  int unsigned       lent_addr      [L6_NUM_POOLS];
  int unsigned       last_free = 0;
  int unsigned       lends = 0;
  bit                freed_since_lend[L6_NUM_POOLS];
  int unsigned       returns = 0;

  always @(negedge clk) begin
    alloc_merge_quiet = (now > last_free + L6_RECLAIM_DELAY);
    for (int p = 0; p < L6_NUM_POOLS; p++) begin
      alloc_merge_credit[p] = rst_n && merge_alloc_credit_valid[p] && ($urandom_range(15) == 0) &&
                              (!credits_to_deletes || !dut.entry_charged_q);
    end
  end

  always @(posedge clk iff rst_n) begin
    if (merge_delta_take) begin
      l6_pool_pages_t first;
      first = delta_merge_charged ? l6_hold_pages(delta_merge_route.len) : '0;
      for (int p = 0; p < L6_NUM_POOLS; p++) hold_of[delta_merge_idx][p] = first[p];
      charged_of[delta_merge_idx] = delta_merge_charged;
      vrf_of[delta_merge_idx]     = delta_merge_route.vrf;
      if (l6_long_entry(delta_merge_route.len)) begin
        long_idx   = delta_merge_idx;
        long_first = first;
        long_held  = 1;
      end
    end

    // A credit refills the running add, or a suspended long add of the same
    // VRF while a delete runs
    for (int p = 0; p < L6_NUM_POOLS; p++) begin
      if (alloc_merge_credit[p]) begin
        if (charged_of[dut.entry_idx_q]) hold_of[dut.entry_idx_q][p]++;
        else begin
          hold_of[long_idx][p]++;
          long_credits++;
        end
      end
    end

    // A short add that retires passes its unused hold to a suspended long add
    // of its VRF, up to that add's first hold
    if (merge_alloc_release_valid) begin
      for (int p = 0; p < L6_NUM_POOLS; p++) begin
        int give;
        give = 0;
        if (long_held && (merge_delta_retire_idx != long_idx) && charged_of[long_idx] &&
            (vrf_of[long_idx] == vrf_of[merge_delta_retire_idx])) begin
          give = long_first[p] - hold_of[long_idx][p];
          if (give < 0) give = 0;
          if (give > hold_of[merge_delta_retire_idx][p]) give = hold_of[merge_delta_retire_idx][p];
          if (give != 0) passes++;
        end
        if (merge_alloc_release_pages[p] != hold_of[merge_delta_retire_idx][p] - give) begin
          $error("release of pool %0d gives %0d hold pages, the allocator model counts %0d", p,
                 merge_alloc_release_pages[p], hold_of[merge_delta_retire_idx][p] - give);
          errors++;
        end
        hold_of[long_idx][p] += give;
      end
    end
    if (merge_delta_retire && long_held && (merge_delta_retire_idx == long_idx)) long_held = 0;
  end

  always @(posedge clk iff rst_n) begin
    alloc_merge_rsp_valid <= 1'b0;
    alloc_merge_rsp_page  <= 1'b0;
    alloc_merge_rsp_lent  <= 1'b0;
    if (now == last_free + L6_RECLAIM_DELAY) begin
      for (int p = 0; p < L6_NUM_POOLS; p++) begin
        if (alloc_merge_lent[p] && freed_since_lend[p] && home_random && ($urandom_range(1) == 0)) begin
          alloc_merge_lent[p] <= 1'b0;
        end
      end
    end
    if (merge_alloc_req_valid && alloc_merge_req_ready) begin
      int unsigned size;
      size = 1 << merge_alloc_req.size_class;
      alloc_addr = (alloc_next[merge_alloc_req.pool] + size - 1) & ~(size - 1);
      reused = 0;
      foreach (free_list[merge_alloc_req.pool][i]) begin
        if (!reused && (free_list[merge_alloc_req.pool][i].size_class == merge_alloc_req.size_class) &&
            (now > free_list[merge_alloc_req.pool][i].cycle + L6_RECLAIM_DELAY)) begin
          alloc_addr = free_list[merge_alloc_req.pool][i].addr;
          free_list[merge_alloc_req.pool].delete(i);
          freed[merge_alloc_req.pool].delete(alloc_addr);
          reused = 1;
          reuses++;
        end
      end
      if (!reused) alloc_next[merge_alloc_req.pool] = alloc_addr + size;
      if (alloc_next[merge_alloc_req.pool] > 65536) begin
        $error("allocator model: pool %0d exhausted", merge_alloc_req.pool);
        errors++;
      end
      alloc_lent = squeeze && (merge_alloc_req.mode == ALLOC_RESERVE);
      if (alloc_lent) begin
        if (alloc_merge_lent[merge_alloc_req.pool]) begin
          $error("reserve page of pool %0d lent while already lent", merge_alloc_req.pool);
          errors++;
        end
        alloc_addr = 32'hc000 + (1 << l6_pool_top(merge_alloc_req.pool)) * lends;
        lent_addr[merge_alloc_req.pool] = alloc_addr;
        freed_since_lend[merge_alloc_req.pool] = 0;
        alloc_merge_lent[merge_alloc_req.pool] <= 1'b1;
        lends++;
      end
      held[merge_alloc_req.pool][POOL_ADDR_W'(alloc_addr)] = '{vrf: merge_alloc_req.vrf,
                                                              size_class: merge_alloc_req.size_class};
      alloc_page = (merge_alloc_req.mode == ALLOC_HOLD) &&
                   (((alloc_addr % (1 << l6_pool_top(merge_alloc_req.pool))) == 0) ||
                    (credits_to_deletes && (hold_of[dut.entry_idx_q][merge_alloc_req.pool] > 0)));
      if (alloc_page) begin
        if (hold_of[dut.entry_idx_q][merge_alloc_req.pool] == 0) begin
          $error("pool %0d: a hold page taken with none left", merge_alloc_req.pool);
          errors++;
        end
        hold_of[dut.entry_idx_q][merge_alloc_req.pool]--;
      end
      alloc_busy <= 1'b1;
      alloc_due = now + ALLOC_LATENCY;
    end
    if (alloc_busy && (now == alloc_due)) begin
      alloc_merge_rsp_valid <= 1'b1;
      alloc_merge_rsp_addr  <= POOL_ADDR_W'(alloc_addr);
      alloc_merge_rsp_page  <= alloc_page;
      alloc_merge_rsp_lent  <= alloc_lent;
      alloc_busy <= 1'b0;
    end
    if (merge_alloc_free_valid) begin
      if (freed[merge_alloc_free.pool].exists(merge_alloc_free.addr)) begin
        $error("block %0d of pool %0d freed twice", merge_alloc_free.addr, merge_alloc_free.pool);
        errors++;
      end else if (!held[merge_alloc_free.pool].exists(merge_alloc_free.addr)) begin
        $error("block %0d of pool %0d freed but never handed out", merge_alloc_free.addr, merge_alloc_free.pool);
        errors++;
      end else if ((held[merge_alloc_free.pool][merge_alloc_free.addr].vrf != merge_alloc_free.vrf) ||
                   (held[merge_alloc_free.pool][merge_alloc_free.addr].size_class != merge_alloc_free.size_class)) begin
        $error("block %0d of pool %0d freed as VRF %0d class %0d, handed out as VRF %0d class %0d",
               merge_alloc_free.addr, merge_alloc_free.pool, merge_alloc_free.vrf, merge_alloc_free.size_class,
               held[merge_alloc_free.pool][merge_alloc_free.addr].vrf,
               held[merge_alloc_free.pool][merge_alloc_free.addr].size_class);
        errors++;
      end
      held[merge_alloc_free.pool].delete(merge_alloc_free.addr);
      freed[merge_alloc_free.pool][merge_alloc_free.addr] = 1;
      if (merge_alloc_free.addr < 16'hc000) begin
        free_list[merge_alloc_free.pool].push_back('{addr: merge_alloc_free.addr,
                                                    size_class: merge_alloc_free.size_class, cycle: now});
      end
      last_free = now;
      freed_since_lend[merge_alloc_free.pool] = 1;
      if (alloc_merge_lent[merge_alloc_free.pool] && (merge_alloc_free.addr == lent_addr[merge_alloc_free.pool])) begin
        alloc_merge_lent[merge_alloc_free.pool] <= 1'b0;
        returns++;
      end
    end
  end

  // ===========================================================================
  // Reference routes and the trie read back
  // ===========================================================================

  typedef struct {
    bit [127:0] prefix;
    int         len;
    int         nh;
  } route_s;

  route_s routes[NUM_VRF][$];

  function automatic bit [127:0] mask_of(input int len);
    return (len == 0) ? '0 : ~(128'h0) << (128 - len);
  endfunction

  function automatic int find_in(input route_s list[$], input bit [127:0] prefix, input int len);
    foreach (list[i]) if ((list[i].len == len) && (list[i].prefix == prefix)) return i;
    return -1;
  endfunction

  function automatic int find_route(input int vrf, input bit [127:0] prefix, input int len);
    return find_in(routes[vrf], prefix, len);
  endfunction

  // Longest route of the VRF over the address, shorter than limit when given
  function automatic int longest(input int vrf, input bit [127:0] addr, input int limit);
    int best;
    best = -1;
    for (int i = 0; i < routes[vrf].size(); i++) begin
      if ((routes[vrf][i].len < limit) && (((addr ^ routes[vrf][i].prefix) & mask_of(
              routes[vrf][i].len
          )) == '0) && ((best < 0) || (routes[vrf][i].len > routes[vrf][best].len))) begin
        best = i;
      end
    end
    return best;
  endfunction

  function automatic int stage_of(input int len);
    return (len <= 16) ? 1 : (len - 1) / 8;
  endfunction

  // Longest route of one stage over the address bits above and at the stage
  function automatic l6_route_t expected_cover(input int vrf, input bit [127:0] addr, input int stage);
    l6_route_t cov;
    cov = '0;
    for (int i = 0; i < routes[vrf].size(); i++) begin
      if ((routes[vrf][i].len != 0) && (stage_of(
              routes[vrf][i].len
          ) == stage) && (((addr ^ routes[vrf][i].prefix) & mask_of(
              routes[vrf][i].len
          )) == '0) && (!cov.valid || (routes[vrf][i].len > cov.len))) begin
        cov = '{valid: 1'b1, len: L6_LEN_W'(routes[vrf][i].len), nh: NH_W'(routes[vrf][i].nh)};
      end
    end
    return cov;
  endfunction

  function automatic int popcount(input bit [15:0] bits);
    int total;
    total = 0;
    for (int b = 0; b < 16; b++) total += bits[b];
    return total;
  endfunction

  // Leaf of a position in a group or chunk, read as a lookup would
  function automatic l6_leaf_t node_leaf(input int stage, input int unsigned addr, input bit dense, input int pos,
                                         input int accept = -1);
    code_word_t    code;
    sparse_word_t  sparse;
    int            index;
    int            leaf_ram;
    l6_leaf_word_t word;
    leaf_ram = (stage == 1) ? L6_RAM_LF1 : l6_ram_leaf(stage);
    if (stage == 1 || dense) begin
      code = code_word_t
          '(read_at((stage == 1) ? L6_RAM_G1 : l6_ram_chunk(stage), (stage == 1) ? addr : addr + (pos >> 6), accept));
      index = code.base * 4 + code.offset[(pos>>4)&3] +
          popcount(code.codeword[(pos>>4)&3] & ((32'd2 << (pos & 15)) - 1)) - 1;
    end else begin
      sparse = sparse_word_t'(read_at(l6_ram_chunk(stage), addr, accept));
      index  = sparse.base * 4;
      for (int k = 1; k < SPARSE_HEADS; k++) begin
        if ((k < sparse.count) && (sparse.head[k] <= pos)) index++;
      end
    end
    word = l6_leaf_word_t'(read_at(leaf_ram, index / 4, accept));
    return word[index%4];
  endfunction

  function automatic l6_route_t leaf_route(input l6_leaf_t leaf);
    return '{valid: leaf.kind == LEAF_ROUTE, len: leaf.data[NH_W+:L6_LEN_W], nh: leaf.data[NH_W-1:0]};
  endfunction

  // Lookup through the trie as the pipeline performs it
  function automatic l6_route_t trie_lookup(input int vrf, input bit [127:0] addr, input int accept = -1,
                                            input bit with_default = 1'b1);
    l6_route_t      best;
    l6_leaf_t       leaf;
    l6_pointer_t    pointer;
    l6_cover_word_t cov;
    int             stage;
    best  = '0;
    stage = 1;
    leaf  = node_leaf(1, (vrf << 10) | addr[127:118], 1'b0, addr[117:112], accept);
    for (int depth = 0; depth < L6_STAGES; depth++) begin
      if (leaf.kind == LEAF_ROUTE) best = leaf_route(leaf);
      if (!leaf.kind[1]) break;
      pointer = l6_pointer_t'(leaf.data);
      if (pointer.stage <= stage) begin
        $error("pointer from stage %0d to stage %0d", stage, pointer.stage);
        errors++;
        break;
      end
      stage = pointer.stage;
      cov   = l6_cover_word_t'(read_at(l6_ram_cover(stage), pointer.addr, accept));
      if (cov.cover_route.valid) best = cov.cover_route;
      if (cov.path != (addr[127:8] & ~({120{1'b1}} >> (8 * stage)))) break;
      leaf = node_leaf(stage, pointer.addr, leaf.kind == LEAF_DENSE_PTR, addr[127-8*stage-:8], accept);
    end
    if (!best.valid && with_default) best = l6_route_t'(read_at(L6_RAM_DEF, vrf, accept));
    return best;
  endfunction

  function automatic l6_route_t model_lookup(input int vrf, input bit [127:0] addr);
    int best;
    best = longest(vrf, addr, 129);
    if (best < 0) return '0;
    return '{valid: 1'b1, len: L6_LEN_W'(routes[vrf][best].len), nh: NH_W'(routes[vrf][best].nh)};
  endfunction

  task automatic probe(input int vrf, input bit [127:0] addr, input string label);
    l6_route_t got;
    l6_route_t want;
    got  = resolve_at(vrf, addr, -1, 1'b0, '0);
    want = model_lookup(vrf, addr);
    if (got != want) begin
      $error("%s: VRF %0d %h gives valid %0d /%0d nh %0d, expected valid %0d /%0d nh %0d", label, vrf, addr, got.valid,
             got.len, got.nh, want.valid, want.len, want.nh);
      errors++;
    end
  endtask

  // Blocks reached by the walk below, with the VRF of the group they hang from,
  // and the unreachable blocks already reported, so a leak fails one entry
  int reached[L6_NUM_POOLS][int unsigned];
  bit leaked [L6_NUM_POOLS][int unsigned];

  // Every reachable chunk: its cover is the longest route of its parent's
  // stage over its path, its path leads to it, and none of its blocks is freed
  task automatic check_node(input int vrf, input int stage, input int unsigned addr, input bit dense,
                            input bit [127:0] region, input int parent_stage, input string label);
    l6_cover_word_t cov;
    l6_route_t      want;
    l6_leaf_t       leaf;
    l6_pointer_t    pointer;
    code_word_t     code;
    sparse_word_t   sparse;
    int             positions;
    if (stage > 1) begin
      cov  = l6_cover_word_t'(read_ram(l6_ram_cover(stage), addr));
      want = expected_cover(vrf, {cov.path, 8'h00}, parent_stage);
      if (cov.cover_route != want) begin
        $error("%s: chunk %0d at stage %0d has cov valid %0d /%0d nh %0d, expected valid %0d /%0d nh %0d", label, addr,
               stage, cov.cover_route.valid, cov.cover_route.len, cov.cover_route.nh, want.valid, want.len, want.nh);
        errors++;
      end
      if (({cov.path, 8'h00} & mask_of(8 * parent_stage + 8)) != (region & mask_of(8 * parent_stage + 8))) begin
        $error("%s: chunk %0d at stage %0d has a path off its parent position", label, addr, stage);
        errors++;
      end
      if (freed[l6_pool_chunk(stage)].exists(addr)) begin
        $error("%s: chunk %0d of stage %0d is reachable after its free", label, addr, stage);
        errors++;
      end
      code   = code_word_t'(read_ram(l6_ram_chunk(stage), addr));
      sparse = sparse_word_t'(read_ram(l6_ram_chunk(stage), addr));
      reached[l6_pool_chunk(stage)][addr] = vrf;
      reached[l6_pool_leaf(stage)][dense ? code.base : sparse.base] = vrf;
      region = {cov.path, 8'h00};
    end
    positions = (stage == 1) ? 64 : 256;
    for (int pos = 0; pos < positions; pos++) begin
      leaf = node_leaf(stage, addr, dense, pos);
      if (leaf.kind[1]) begin
        bit [127:0] child_region;
        pointer = l6_pointer_t'(leaf.data);
        child_region = region;
        if (stage == 1) child_region[117:112] = pos[5:0];
        else child_region[127-8*stage-:8] = pos[7:0];
        check_node(vrf, pointer.stage, pointer.addr, leaf.kind == LEAF_DENSE_PTR, child_region, stage, label);
      end
    end
  endtask

  task automatic check_all(input string label);
    code_word_t group;
    foreach (reached[p]) reached[p].delete();
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int g = 0; g < 1024; g++) begin
        group = code_word_t'(read_ram(L6_RAM_G1, (vrf << 10) | g));
        if ((group.base != 0) || (group.codeword != 64'd1) || (group.offset != {6'd1, 6'd1, 6'd1, 6'd0})) begin
          if (freed[L6_POOL_LF1].exists(group.base)) begin
            $error("%s: LF1 segment %0d of group %0d is reachable after its free", label, group.base, g);
            errors++;
          end
          if (group.base != 0) reached[L6_POOL_LF1][group.base] = vrf;
          check_node(vrf, 1, (vrf << 10) | g, 1'b0, {g[9:0], 118'h0}, 0, label);
        end
      end
    end

    // Every block handed out and not freed hangs in the trie of its own VRF
    foreach (held[p, addr]) begin
      if (!reached[p].exists(addr)) begin
        if (!leaked[p].exists(addr)) begin
          $error("%s: block %0d of pool %0d is held by VRF %0d but unreachable", label, addr, p, held[p][addr].vrf);
          errors++;
        end
        leaked[p][addr] = 1;
      end else if (reached[p][addr] != held[p][addr].vrf) begin
        $error("%s: block %0d of pool %0d is held by VRF %0d but reached from VRF %0d", label, addr, p,
               held[p][addr].vrf, reached[p][addr]);
        errors++;
      end
    end
    foreach (reached[p, addr]) begin
      if (!held[p].exists(addr)) begin
        $error("%s: block %0d of pool %0d is reachable but not held", label, addr, p);
        errors++;
      end
    end
  endtask

  // Addresses worth a probe after an entry: each route's first and last
  // address, the entry's own range, and random addresses near both
  task automatic probe_all(input int vrf, input bit [127:0] prefix, input int len, input string label);
    bit [127:0] addr;
    probe(vrf, prefix, label);
    probe(vrf, prefix | ~mask_of(len), label);
    for (int i = 0; i < routes[vrf].size(); i++) begin
      probe(vrf, routes[vrf][i].prefix, label);
      probe(vrf, routes[vrf][i].prefix | ~mask_of(routes[vrf][i].len), label);
    end
    for (int k = 0; k < RANDOM_PROBES; k++) begin
      addr = {$urandom, $urandom, $urandom, $urandom};
      probe(vrf, (prefix & mask_of(len - (k % 12))) | (addr & ~mask_of(len - (k % 12))), label);
      if (routes[vrf].size() != 0) begin
        int pick;
        pick = $urandom_range(routes[vrf].size() - 1);
        probe(vrf, routes[vrf][pick].prefix | (addr & ~mask_of(routes[vrf][pick].len)), label);
      end
    end
  endtask

  // ===========================================================================
  // Lookups through a merge
  // ===========================================================================

  // While an entry is merged its delta entry stays visible, so a lookup
  // accepted in any cycle must give the longest match of the table with the
  // entry applied, from the trie as it stood then combined with the entry. A
  // lookup accepted before the entry was offered must see none of its writes.
  // Entries follow each other at once, so two records are kept, one for the
  // entry under merge and one for the entry before it.
  localparam int unsigned FLIGHT_BEFORE = L6_CYC_RESOLVE + 2;

  bit              flight_active [2];
  int unsigned     flight_first  [2];
  int unsigned     flight_retire [2];
  int              flight_vrf    [2];
  l6_delta_route_t flight_entry  [2];
  route_s          flight_before [2][$];
  route_s          flight_after  [2][$];
  bit      [127:0] flight_addr   [2][8];
  string           flight_label  [2];
  bit              flight_listed [2];
  int              flight_slot = 0;
  int unsigned     flight_probes = 0;

  function automatic l6_route_t longest_in(input route_s list[$], input bit [127:0] addr);
    l6_route_t best;
    best = '0;
    foreach (list[i]) begin
      if ((((addr ^ list[i].prefix) & mask_of(list[i].len)) == '0) && (!best.valid || (list[i].len > best.len))) begin
        best = '{valid: 1'b1, len: L6_LEN_W'(list[i].len), nh: NH_W'(list[i].nh)};
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Entries committed ahead of their merge
  // ===========================================================================

  // Each version of such an entry is visible from the cycle after its commit
  // to its retirement, its overwrite or the rewrite of its fallback. While
  // any is kept, lookups of its VRF are compared with the committed tables
  // logged below instead of the tables of the entry under merge.
  localparam int OPEN = 32'h3fff_ffff;

  typedef struct {
    int              idx;
    int              from;
    int              through;
    bit              taken;
    bit              charged;
    l6_delta_route_t entry;
  } ahead_t;

  ahead_t      ahead         [$];
  bit          log_on = 0;
  int          log_vrf = 0;
  int          log_size = 0;
  route_s      log_table     [8][$];
  int          log_from      [8];
  route_s      merged        [$];

  function automatic l6_route_t logged_lookup(input int accept, input bit [127:0] addr);
    for (int i = log_size - 1; i > 0; i--) begin
      if (accept >= log_from[i]) return longest_in(log_table[i], addr);
    end
    return longest_in(log_table[0], addr);
  endfunction

  function automatic bit entry_matches(input l6_delta_route_t entry, input int vrf, input bit [127:0] addr);
    return (int'(entry.vrf) == vrf) && (((addr ^ entry.prefix) & mask_of(entry.len)) == '0);
  endfunction

  // Result by the resolve rule: the longest visible entry decides when it
  // matches and the trie has nothing as long, else the trie, else the default
  // route. Entries committed ahead of their merge are visible from their own
  // records; a lookup of the trie as it stands sees them as in the next cycle.
  function automatic l6_route_t resolve_at(input int vrf, input bit [127:0] addr, input int accept,
                                           input bit entry_visible, input l6_delta_route_t entry);
    l6_route_t trie;
    int        seen;
    trie = trie_lookup(vrf, addr, accept, 1'b0);
    entry_visible = entry_visible && entry_matches(entry, vrf, addr);
    seen = (accept < 0) ? int'(now) + 1 : accept;
    foreach (ahead[i]) begin
      if ((ahead[i].from <= seen) && (seen <= ahead[i].through) && entry_matches(ahead[i].entry, vrf, addr) &&
          (!entry_visible || (ahead[i].entry.len > entry.len))) begin
        entry = ahead[i].entry;
        entry_visible = 1'b1;
      end
    end
    if (entry_visible && (!trie.valid || (trie.len <= entry.len))) begin
      return entry.del ? entry.fallback : '{valid: 1'b1, len: entry.len, nh: entry.nh};
    end
    if (trie.valid) return trie;
    return l6_route_t'(read_at(L6_RAM_DEF, vrf, accept));
  endfunction

  task automatic flight_probe(input int slot, input int accept, input bit [127:0] addr);
    l6_route_t got;
    l6_route_t want;
    int        other;
    other = 1 - slot;
    if (accept < int'(flight_first[slot])) begin
      got  = resolve_at(flight_vrf[slot], addr, accept,
                        !flight_listed[other] && (accept >= int'(flight_first[other])) &&
                        (accept <= int'(flight_retire[other])), flight_entry[other]);
      want = longest_in(flight_before[slot], addr);
    end else begin
      got  = resolve_at(flight_vrf[slot], addr, accept, !flight_listed[slot] && (accept <= int'(flight_retire[slot])),
                        flight_entry[slot]);
      want = longest_in(flight_after[slot], addr);
    end
    if (log_on && (flight_vrf[slot] == log_vrf)) want = logged_lookup(accept, addr);
    flight_probes++;
    if (got != want) begin
      $error("%s: lookup accepted in cycle %0d on %h gives valid %0d /%0d nh %0d, expected valid %0d /%0d nh %0d",
             flight_label[slot], accept, addr, got.valid, got.len, got.nh, want.valid, want.len, want.nh);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (flight_active[slot] && (now >= L6_LATENCY)) begin
        int accept;
        int start;
        accept = now - L6_LATENCY;
        start  = int'(flight_first[slot]) - int'(FLIGHT_BEFORE);
        if (start < int'(flight_first[1-slot])) start = int'(flight_first[1-slot]);
        if ((accept >= start) && (accept <= int'(flight_retire[slot]) + 4) && (accept % 3 == slot)) begin
          for (int k = 0; k < 2; k++) begin
            flight_probe(slot, accept, flight_addr[slot][((accept/3)*2+k)%8]);
          end
        end
        if (accept > int'(flight_retire[slot]) + 4) flight_active[slot] = 0;
      end
    end
  end

  // ===========================================================================
  // Merge cases reached
  // ===========================================================================

  // Counted from the sequencer's decisions, so the summary shows that every
  // case of the walk was taken at least once
  int unsigned seen_rebuild = 0;
  int unsigned seen_new = 0;
  int unsigned seen_above = 0;
  int unsigned seen_branch = 0;
  int unsigned seen_parent = 0;
  int unsigned seen_removal = 0;
  int unsigned seen_collapse = 0;
  int unsigned seen_kept = 0;
  int unsigned seen_dense = 0;
  int unsigned seen_covers = 0;
  int unsigned seen_move_group = 0;
  int unsigned seen_move_segment = 0;
  int unsigned seen_move_dense = 0;
  int unsigned seen_move_chunk = 0;

  always @(posedge clk iff rst_n) begin
    if (dut.u_seq.state_q.name() == "SEQ_DECIDE") begin
      case (dut.u_seq.job_q.name())
        "JOB_ROUTE": begin
          seen_rebuild++;
          if ((dut.u_seq.node_stage_q != 1) && !dut.build_result.occupied) seen_removal++;
        end
        "JOB_NEW": begin
          if (dut.u_seq.case_q.name() == "CASE_NEW") seen_new++;
          if (dut.u_seq.case_q.name() == "CASE_ABOVE") seen_above++;
          if (dut.u_seq.case_q.name() == "CASE_BRANCH") seen_branch++;
        end
        "JOB_PARENT": seen_parent++;
        default: ;
      endcase
      if ((dut.u_seq.node_stage_q != 1) && (dut.build_result.count > SPARSE_HEADS) && !dut.u_seq.node_dense_q) begin
        seen_dense++;
      end
    end
    if ((dut.u_seq.state_q.name() == "SEQ_CHILD_WAIT") && dut.u_commit.collapse_check_q &&
        dut.ram_merge_rsp[dut.u_commit.child_cover_ram].valid) begin
      if (dut.u_commit.child_cover_after.route.valid) seen_kept++;
      else seen_collapse++;
    end
    if (dut.cover_ramq_push_valid && dut.cover_ramq_push.write) seen_covers++;
    if (dut.u_reloc.state_q.name() == "ST_FREE") begin
      if (dut.u_reloc.move_q.name() == "MOVE_CHUNK") seen_move_chunk++;
      else if (dut.u_reloc.rec_q.group) seen_move_group++;
      else if (dut.u_reloc.rec_q.dense) seen_move_dense++;
      else seen_move_segment++;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  int unsigned merge_cycles_max = 0;
  int unsigned entry_count = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  // An add counts when its key was absent, a delete when it was present
  task automatic check_count(input string label, input bit del, input bit existed, input bit counted,
                             input bit count_add);
    if (counted != (del ? existed : !existed) || (counted && (count_add == del))) begin
      $error("%s: route count pulse %0d (add %0d), expected %0d", label, counted, count_add, del ? existed : !existed);
      errors++;
    end
  endtask

  // Routes with one command applied
  function automatic void apply_route(ref route_s list[$], input bit del, input bit [127:0] prefix, input int len,
                                      input int nh);
    int found;
    found = find_in(list, prefix, len);
    if (del) begin
      if (found >= 0) list.delete(found);
    end else if (found >= 0) begin
      list[found].nh = nh;
    end else begin
      list.push_back('{prefix: prefix, len: len, nh: nh});
    end
  endfunction

  // Delta entry of one command, its fallback taken from the committed routes
  function automatic l6_delta_route_t make_entry(input bit del, input int vrf, input bit [127:0] prefix,
                                                 input int len, input int nh);
    l6_delta_route_t entry;
    int              fallback;
    prefix   = prefix & mask_of(len);
    fallback = longest(vrf, prefix, len);
    entry = '0;
    entry.del = del;
    entry.vrf = VRF_W'(vrf);
    entry.prefix = prefix;
    entry.len = L6_LEN_W'(len);
    entry.nh = del ? '0 : NH_W'(nh);
    if (del && (fallback >= 0)) begin
      entry.fallback = '{
          valid: 1'b1,
          len: L6_LEN_W'(routes[vrf][fallback].len),
          nh: NH_W'(routes[vrf][fallback].nh)
      };
    end
    return entry;
  endfunction

  // One entry offered, merged and checked against the tables before and
  // after it. A listed entry is visible to lookups through its own records.
  task automatic offer(input int idx, input l6_delta_route_t entry, input bit charged, input bit existed,
                       input route_s routes_before[$], input route_s routes_after[$], input bit listed,
                       input string label);
    int          vrf;
    bit          counted;
    bit          count_add;
    int unsigned start;
    int          errors_before;
    int unsigned merge_time;
    int          slot;
    vrf = entry.vrf;
    errors_before = errors;

    // Table before and after the entry, and the addresses looked up through
    // its merge, in a record whose previous window has closed
    slot = flight_slot;
    while (flight_active[slot]) @(posedge clk);
    flight_before[slot] = routes_before;
    flight_after[slot]  = routes_after;
    flight_addr[slot][0] = entry.prefix;
    flight_addr[slot][1] = entry.prefix | ~mask_of(entry.len);
    for (int k = 2; k < 8; k++) begin
      bit [127:0] noise;
      int         near;
      noise = {$urandom, $urandom, $urandom, $urandom};
      near  = (k < 5) ? entry.len : ((entry.len > 8 * (k - 2)) ? entry.len - 8 * (k - 2) : 0);
      flight_addr[slot][k] = (entry.prefix & mask_of(near)) | (noise & ~mask_of(near));
    end

    @(negedge clk);
    flight_vrf[slot]    = vrf;
    flight_entry[slot]  = entry;
    flight_listed[slot] = listed;
    flight_label[slot]  = label;
    flight_first[slot]  = now;
    flight_retire[slot] = OPEN;
    flight_active[slot] = 1;
    delta_merge_valid   = 1'b1;
    delta_merge_idx     = DELTA_IDX_W'(idx);
    delta_merge_route   = entry;
    delta_merge_charged = charged;
    start               = now;
    @(posedge clk);
    while (!merge_delta_take) @(posedge clk);
    @(negedge clk);
    delta_merge_valid = 1'b0;
    counted = 0;
    while (!merge_delta_retire) begin
      @(posedge clk);
      if (now - start > MERGE_WATCHDOG) begin
        $error("%s: entry not retired within %0d cycles", label, MERGE_WATCHDOG);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
    if (merge_delta_retire_idx != DELTA_IDX_W'(idx)) begin
      $error("%s: retired entry %0d, expected %0d", label, merge_delta_retire_idx, idx);
      errors++;
    end
    flight_retire[slot] = now;
    flight_slot = 1 - slot;
    counted   = merge_regs_route_valid;
    count_add = merge_regs_route_add;
    merge_time = now - start;
    if (merge_time > merge_cycles_max) merge_cycles_max = merge_time;

    // Reference after the entry
    check_count(label, entry.del, existed, counted, count_add);
    if (listed) begin
      foreach (ahead[i]) if ((ahead[i].idx == idx) && (ahead[i].through == OPEN)) ahead[i].through = now;
      apply_route(merged, entry.del, entry.prefix, entry.len, entry.nh);
    end else begin
      routes[vrf] = flight_after[slot];
    end

    // Every write has been performed once the entry retires, so the trie is
    // read back at once and the next entry follows while tokens are in flight
    if (alloc_merge_lent != '0) begin
      $error("%s: retired with reserve pages %h still lent", label, alloc_merge_lent);
      errors++;
    end
    probe_all(vrf, entry.prefix, entry.len, label);
    check_all(label);
    if (errors == errors_before) passed++;
    else failed++;
    $display("%-44s %s VRF %0d /%0d  %0d cycles", label, entry.del ? "delete" : "add   ", vrf, entry.len, merge_time);
  endtask

  task automatic merge(input bit del, input int vrf, input bit [127:0] prefix, input int len, input int nh,
                       input string label);
    l6_delta_route_t entry;
    route_s          routes_after [$];
    int              idx;
    entry        = make_entry(del, vrf, prefix, len, nh);
    routes_after = routes[vrf];
    apply_route(routes_after, del, entry.prefix, len, nh);
    idx = entry_count;
    entry_count++;
    offer(idx, entry, !del, find_route(vrf, entry.prefix, len) >= 0, routes[vrf], routes_after, 1'b0, label);
  endtask

  // A command committed ahead of its merge overwrites the pending entry of its
  // key and rewrites the fallback of every delete inside its prefix, as the
  // delta buffer does. The delta index of its entry is returned.
  function automatic int commit_ahead(input bit del, input int vrf, input bit [127:0] prefix, input int len,
                                      input int nh);
    l6_delta_route_t entry;
    l6_delta_route_t inner;
    int              idx;
    bit              charged;
    int              count;
    entry   = make_entry(del, vrf, prefix, len, nh);
    idx     = -1;
    charged = !del;
    count   = ahead.size();
    for (int i = 0; i < count; i++) begin
      inner = ahead[i].entry;
      if ((ahead[i].through != OPEN) || (int'(inner.vrf) != vrf)) continue;
      if ((inner.len == entry.len) && (inner.prefix == entry.prefix)) begin
        ahead[i].through = now;
        if (!ahead[i].taken) begin
          idx     = ahead[i].idx;
          charged = charged || ahead[i].charged;
        end
      end else if (inner.del && (inner.len > entry.len) && (((inner.prefix ^ entry.prefix) & mask_of(len)) == '0)) begin
        if (!del && (!inner.fallback.valid || (len >= inner.fallback.len))) begin
          inner.fallback = '{valid: 1'b1, len: L6_LEN_W'(len), nh: NH_W'(nh)};
        end else if (del && inner.fallback.valid && (inner.fallback.len == len)) begin
          inner.fallback = entry.fallback;
        end else begin
          continue;
        end
        ahead[i].through = now;
        ahead.push_back('{idx: ahead[i].idx, from: now + 1, through: OPEN, taken: ahead[i].taken,
                          charged: ahead[i].charged, entry: inner});
      end
    end
    if (idx < 0) begin
      idx = entry_count;
      entry_count++;
    end
    ahead.push_back('{idx: idx, from: now + 1, through: OPEN, taken: 1'b0, charged: charged, entry: entry});
    apply_route(routes[vrf], del, entry.prefix, len, nh);
    if (log_size == 8) begin
      $error("more than 7 commits ahead of their merge");
      errors++;
    end else begin
      log_table[log_size] = routes[vrf];
      log_from[log_size]  = now + 1;
      log_size++;
    end
    return idx;
  endfunction

  // The entry of a delta index as it now stands, counted against the routes
  // of the entries retired before it
  task automatic offer_ahead(input int idx, input string label);
    int pick;
    int vrf;
    pick = -1;
    foreach (ahead[i]) if ((ahead[i].idx == idx) && (ahead[i].through == OPEN)) pick = i;
    if (pick < 0) begin
      $error("%s: no entry %0d to offer", label, idx);
      errors++;
      failed++;
      return;
    end
    ahead[pick].taken = 1'b1;
    vrf = ahead[pick].entry.vrf;
    offer(idx, ahead[pick].entry, ahead[pick].charged,
          find_in(merged, ahead[pick].entry.prefix, ahead[pick].entry.len) >= 0, routes[vrf], routes[vrf], 1'b1,
          label);
  endtask

  task automatic begin_ahead(input int vrf);
    log_on       = 1;
    log_vrf      = vrf;
    log_table[0] = routes[vrf];
    log_from[0]  = 0;
    log_size     = 1;
    merged       = routes[vrf];
  endtask

  // Once every entry committed ahead has retired and its lookups are done
  task automatic end_ahead();
    foreach (ahead[i]) begin
      if (ahead[i].through == OPEN) begin
        $error("entry %0d committed ahead of its merge was never merged", ahead[i].idx);
        errors++;
      end
    end
    while (flight_active[0] || flight_active[1]) @(posedge clk);
    log_on = 0;
    ahead.delete();
  endtask

  // A long entry with short adds offered in the rounds between its steps, as
  // the delta buffer does. Lookups are checked once all of them have retired.
  task automatic long_with_rounds(input bit del, input int vrf, input bit [127:0] prefix, input int len,
                                  input int nh, input route_s shorts[$], input string label);
    l6_delta_route_t entry;
    int              long_idx;
    int              existing;
    int              next;
    int              rounds;
    int              errors_before;
    route_s          applied;
    route_s          committed     [$];
    bit              short_existed;
    errors_before = errors;
    prefix   = prefix & mask_of(len);
    existing = find_route(vrf, prefix, len);
    entry    = make_entry(del, vrf, prefix, len, nh);
    long_idx = entry_count;
    entry_count++;

    @(negedge clk);
    delta_merge_valid   = 1'b1;
    delta_merge_idx     = DELTA_IDX_W'(long_idx);
    delta_merge_route   = entry;
    delta_merge_charged = !del;
    @(posedge clk);
    while (!merge_delta_take) @(posedge clk);
    @(negedge clk);
    delta_merge_valid = 1'b0;

    next   = 0;
    rounds = 0;
    forever begin
      @(posedge clk);
      if (merge_delta_round_start) rounds++;
      if (merge_delta_retire && (merge_delta_retire_idx == DELTA_IDX_W'(long_idx))) begin
        check_count(label, del, existing >= 0, merge_regs_route_valid, merge_regs_route_add);
        break;
      end
      if (merge_delta_round_start) begin
        if (next < shorts.size()) begin
          @(negedge clk);
          round_done          = 1'b0;
          delta_merge_valid   = 1'b1;
          delta_merge_idx     = DELTA_IDX_W'(entry_count);
          delta_merge_route   = '0;
          delta_merge_route.vrf    = VRF_W'(vrf);
          delta_merge_route.prefix = shorts[next].prefix & mask_of(shorts[next].len);
          delta_merge_route.len    = L6_LEN_W'(shorts[next].len);
          delta_merge_route.nh     = (shorts[next].nh < 0) ? '0 : NH_W'(shorts[next].nh);
          delta_merge_route.del    = shorts[next].nh < 0;
          // The long entry committed first, so a delete inside it falls back to it
          if (shorts[next].nh < 0) begin
            committed = routes[vrf];
            apply_route(committed, del, prefix, len, nh);
            committed = committed.find(r) with (r.len < shorts[next].len);
            delta_merge_route.fallback = longest_in(committed, delta_merge_route.prefix);
          end
          delta_merge_charged = shorts[next].nh >= 0;
          applied = shorts[next];
          applied.prefix = applied.prefix & mask_of(applied.len);
          short_existed = find_route(vrf, applied.prefix, applied.len) >= 0;
          @(posedge clk);
          while (!merge_delta_take) @(posedge clk);
          @(negedge clk);
          delta_merge_valid = 1'b0;
          while (!(merge_delta_retire && (merge_delta_retire_idx == DELTA_IDX_W'(entry_count)))) @(posedge clk);
          check_count({label, ", short entry"}, applied.nh < 0, short_existed, merge_regs_route_valid,
                      merge_regs_route_add);
          entry_count++;
          apply_route(routes[vrf], applied.nh < 0, applied.prefix, applied.len, applied.nh);
          next++;
          @(negedge clk);
          round_done = 1'b1;
        end
      end
    end

    // The long entry last
    apply_route(routes[vrf], del, prefix, len, nh);
    repeat (L6_LATENCY + 8) @(posedge clk);
    probe_all(vrf, prefix, len, label);
    foreach (shorts[i]) probe_all(vrf, shorts[i].prefix & mask_of(shorts[i].len), shorts[i].len, label);
    check_all(label);
    if (rounds != (1 << (10 - len))) begin
      $error("%s: %0d rounds started, expected one per group", label, rounds);
      errors++;
    end
    if (next != ((shorts.size() < rounds) ? shorts.size() : rounds - 1)) begin
      $error("%s: %0d of %0d short entries merged between steps", label, next, shorts.size());
      errors++;
    end
    if (errors == errors_before) passed++;
    else failed++;
    $display("%-44s %s VRF %0d /%0d  %0d rounds, %0d short entries between steps", label, del ? "delete" : "add   ",
             vrf, len, rounds, next);

    // Short entries left for the round after the last step
    for (int k = next; k < shorts.size(); k++) begin
      merge(shorts[k].nh < 0, vrf, shorts[k].prefix, shorts[k].len, (shorts[k].nh < 0) ? 0 : shorts[k].nh,
            "short entry after the long entry");
    end
  endtask

  // A route under the longer routes of its stage that fill its range, added
  // before or after them, then modified and deleted
  task automatic hidden_route(input int vrf, input bit [127:0] prefix, input int len, input int longer,
                              input bit longer_first, input string label);
    int unsigned baseline[L6_NUM_POOLS];
    count_held(vrf, baseline);
    if (!longer_first) merge(0, vrf, prefix, len, 500, {label, ", add"});
    for (int k = 0; k < (1 << (longer - len)); k++) begin
      merge(0, vrf, prefix | (128'(k) << (128 - longer)), longer, 510 + k, {label, ", longer add"});
    end
    if (longer_first) merge(0, vrf, prefix, len, 500, {label, ", add"});
    merge(0, vrf, prefix, len, 501, {label, ", modify"});
    merge(1, vrf, prefix, len, 0, {label, ", delete"});
    for (int k = 0; k < (1 << (longer - len)); k++) begin
      merge(1, vrf, prefix | (128'(k) << (128 - longer)), longer, 0, {label, ", longer delete"});
    end
    check_pools(vrf, baseline, label);
  endtask

  // A route split exactly by its two halves, all three deleted ahead of their
  // merge behind a far /128 add. The route's delete commits last, so its
  // fallback passes on to the pending deletes of the halves. Order 0 offers
  // the entries in index order, order 1 the route's delete before the halves,
  // and order 2 adds the route again over its pending delete once the halves
  // have retired. An outer route of the same stage, when outer_len is given,
  // is the fallback that the route's delete passes on.
  task automatic split_route(input int vrf, input bit [127:0] prefix, input int len, input int outer_len,
                             input bit [127:0] far, input int order, input string label);
    int unsigned baseline[L6_NUM_POOLS];
    bit [127:0]  upper;
    int          far_idx;
    int          lower_idx;
    int          upper_idx;
    int          route_idx;
    string       half;
    count_held(vrf, baseline);
    prefix = prefix & mask_of(len);
    upper  = prefix | (128'(1) << (127 - len));
    half   = $sformatf("/%0d", len + 1);
    if (outer_len >= 0) merge(0, vrf, prefix, outer_len, 8, {label, ", outer add"});
    merge(0, vrf, prefix, len, 1, {label, ", add"});
    merge(0, vrf, prefix, len + 1, 2, {label, ", lower ", half, " add"});
    merge(0, vrf, upper, len + 1, 3, {label, ", upper ", half, " add"});

    // Commits ahead of every offer
    begin_ahead(vrf);
    @(negedge clk);
    far_idx = commit_ahead(0, vrf, far, 128, 4);
    @(negedge clk);
    lower_idx = commit_ahead(1, vrf, prefix, len + 1, 0);
    @(negedge clk);
    upper_idx = commit_ahead(1, vrf, upper, len + 1, 0);
    @(negedge clk);
    route_idx = commit_ahead(1, vrf, prefix, len, 0);

    offer_ahead(far_idx, {label, ", far /128 add"});
    if (order == 1) offer_ahead(route_idx, {label, ", delete ahead of its halves"});
    offer_ahead(lower_idx, {label, ", lower ", half, " delete"});
    offer_ahead(upper_idx, {label, ", upper ", half, " delete"});
    if (order == 0) offer_ahead(route_idx, {label, ", delete after its halves"});
    if (order == 2) begin
      @(negedge clk);
      void'(commit_ahead(0, vrf, prefix, len, 5));
      offer_ahead(route_idx, {label, ", add over its pending delete"});
    end
    end_ahead();

    // Added again after the ahead entries, then everything deleted
    if (order != 2) merge(0, vrf, prefix, len, 6, {label, ", later add"});
    merge(0, vrf, prefix, len, 7, {label, ", later modify"});
    merge(1, vrf, prefix, len, 0, {label, ", later delete"});
    merge(1, vrf, far, 128, 0, {label, ", far /128 delete"});
    if (outer_len >= 0) merge(1, vrf, prefix, outer_len, 0, {label, ", outer delete"});
    check_pools(vrf, baseline, label);
  endtask

  // Routes added in list order and deleted in list order or backwards
  task automatic add_then_delete(input int vrf, input route_s list[$], input bit backwards, input string label);
    int unsigned baseline[L6_NUM_POOLS];
    int          pick;
    count_held(vrf, baseline);
    foreach (list[i]) begin
      merge(0, vrf, list[i].prefix, list[i].len, list[i].nh, $sformatf("%s, /%0d add", label, list[i].len));
    end
    for (int i = 0; i < list.size(); i++) begin
      pick = backwards ? list.size() - 1 - i : i;
      merge(1, vrf, list[pick].prefix, list[pick].len, 0, $sformatf("%s, /%0d delete", label, list[pick].len));
    end
    check_pools(vrf, baseline, label);
  endtask

  // Blocks of one VRF in every pool, for the pool check after a case
  function automatic void count_held(input int vrf, output int unsigned count[L6_NUM_POOLS]);
    foreach (count[p]) count[p] = 0;
    foreach (held[p, addr]) begin
      if (held[p][addr].vrf == vrf) count[p]++;
    end
  endfunction

  task automatic check_pools(input int vrf, input int unsigned baseline[L6_NUM_POOLS], input string label);
    int unsigned after[L6_NUM_POOLS];
    int          errors_before;
    errors_before = errors;
    count_held(vrf, after);
    for (int p = 0; p < L6_NUM_POOLS; p++) begin
      if (after[p] != baseline[p]) begin
        $error("%s: VRF %0d holds %0d blocks of pool %0d, %0d before its routes were added", label, vrf, after[p], p,
               baseline[p]);
        errors++;
      end
    end
    if (errors == errors_before) passed++;
    else failed++;
    $display("%-44s pools of VRF %0d", label, vrf);
  endtask

  function automatic bit [127:0] v6(input bit [15:0] a, input bit [15:0] b = 0, input bit [15:0] c = 0,
                                    input bit [15:0] d = 0, input bit [15:0] e = 0, input bit [15:0] f = 0,
                                    input bit [15:0] g = 0, input bit [15:0] h = 0);
    return {a, b, c, d, e, f, g, h};
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  bit [127:0] site;

  initial begin
    delta_merge_valid     = 1'b0;
    delta_merge_idx       = '0;
    delta_merge_route     = '0;
    delta_merge_charged   = 1'b0;
    alloc_merge_rsp_valid = 1'b0;
    alloc_merge_rsp_page  = 1'b0;
    alloc_merge_rsp_lent  = 1'b0;
    alloc_merge_lent      = '0;
    alloc_merge_credit    = '0;
    alloc_merge_rsp_addr  = '0;
    ram_merge_rsp         = '0;
    for (int p = 0; p < L6_NUM_POOLS; p++) alloc_next[p] = (p == L6_POOL_LF1) ? 16 : 0;
    for (int g = 0; g < NUM_VRF * 1024; g++) begin
      code_word_t group;
      group = '0;
      group.codeword[0] = 16'h0001;
      group.offset[1] = 6'd1;
      group.offset[2] = 6'd1;
      group.offset[3] = 6'd1;
      mem[L6_RAM_G1][g] = L6_RAM_DATA_W'(group);
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    site = v6(16'h2001, 16'h0db8, 16'h0001);

    // Default route and level 1
    merge(0, 0, '0, 0, 9, "default route add");
    merge(0, 0, v6(16'h2000), 12, 2, "level-1 /12 add");
    merge(0, 0, v6(16'h2001), 16, 3, "level-1 /16 add");
    merge(0, 0, v6(16'h2001), 16, 4, "level-1 /16 modify");
    merge(1, 0, v6(16'h2000), 12, 0, "level-1 /12 delete");
    merge(1, 0, '0, 0, 0, "default route delete");

    // New route nodes, rebuilt parents and branch nodes (V6-1 first sequence)
    merge(0, 0, site, 48, 10, "new /48 node under the group");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 64, 11, "new /64 node, parent rebuilt");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0200), 64, 12, "branch node above the /64");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 64, 13, "route node rebuild, modify");
    merge(1, 0, site, 48, 0, "V6-1 delete /48, node collapses");

    // V6-1 mirror sequence in VRF 1
    merge(0, 1, site, 48, 20, "V6-1 mirror /48");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 56, 21, "V6-1 mirror /56");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 64, 22, "V6-1 mirror /64 under /56");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 56, 0, "V6-1 mirror /56 delete, collapse");

    // V6-2: more /64s under one /48, sparse then dense, a /56 over one of them
    merge(0, 0, site, 48, 30, "V6-2 /48 again");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0500), 64, 31, "V6-2 third /64");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0300), 64, 32, "V6-2 fourth /64");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0500), 56, 33, "V6-2 /56 over the third");
    for (int k = 6; k < 16; k++) begin
      merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'(k << 8)), 64, 34 + k, "V6-2 /64 toward a dense parent");
    end
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0700), 56, 50, "V6-2 /56 in the dense parent");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0002, 16'h0100), 64, 51, "V6-2 sibling parting at the parent");

    // Deletes whose copies go to the reserve pages and come back
    squeeze = 1;
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0900), 64, 0, "delete in a dense node, reserve lent");
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0700), 56, 0, "/56 delete, reserve lent");
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0a00), 64, 0, "delete in a dense node, reserve lent");
    squeeze = 0;
    merge(0, 0, v6(16'h3001), 16, 67, "level-1 /16 in a group of its own");
    merge(0, 0, v6(16'h3002), 16, 68, "second level-1 /16 in the group");
    squeeze = 1;
    merge(1, 0, v6(16'h3001), 16, 0, "level-1 delete, reserve lent");
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0b00), 64, 0, "delete in a dense node, reserve lent");

    squeeze = 0;

    // A route above an existing deeper node, and its delete
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0009), 48, 60, "/48 for the node above");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0009, 16'h0100), 64, 61, "/64 under it");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0009, 16'h0100), 56, 62, "/56 above the /64 node");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0009, 16'h0100), 56, 63, "/56 modify, node kept");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0009, 16'h0100), 56, 0, "/56 delete, node collapses");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0009, 16'h0100), 64, 0, "/64 delete, node removed");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0009), 48, 0, "/48 delete, node removed");

    // A route taken at once above a node seven stages below its own, whose
    // commit rewrites the cover of that node
    merge(0, 1, v6(16'h54fa, 16'hd4b0, 16'h2729, 16'h696d, 16'h5ad9, 16'h5553, 16'h7e00), 103, 12547,
          "/103 node at stage 12");
    merge(0, 1, v6(16'h54fa, 16'hd4b0, 16'h2720), 43, 13959, "/43 above the stage-12 node");
    probe(1, v6(16'h54fa, 16'hd4b0, 16'h2729, 16'h696d, 16'h5aed, 16'h0285, 16'haf0a, 16'h8376),
          "/43 off the stage-12 node's path");
    merge(1, 1, v6(16'h54fa, 16'hd4b0, 16'h2720), 43, 0, "/43 delete, its node collapses");
    merge(1, 1, v6(16'h54fa, 16'hd4b0, 16'h2729, 16'h696d, 16'h5ad9, 16'h5553, 16'h7e00), 103, 0, "/103 delete");

    // A branch above a node shallower than the route, and a removal whose
    // parent position takes a level-1 route
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0101, 16'h0001), 64, 64, "branch above a shallower node");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0101, 16'h0001), 64, 0, "its delete, the branch collapses");
    merge(0, 1, v6(16'h2001), 16, 65, "level-1 /16 over the sites");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'haaaa), 48, 66, "/48 below the level-1 route");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'haaaa), 48, 0, "its delete, the group takes the route back");

    // Loopbacks and long path skips
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100, 16'h0, 16'h0, 16'h0, 16'h0001), 128, 70, "/128 under a /64");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0077, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0001), 128, 71,
          "/128 skipping twelve bytes");
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0001, 16'h0100, 16'h0, 16'h0, 16'h0, 16'h0001), 128, 0, "/128 delete");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0077, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0002), 128, 72,
          "second /128 parting at byte 15");
    merge(0, 0, v6(16'h2001, 16'h0db8, 16'h0077), 60, 73, "/60 above two /128s");
    squeeze = 1;
    merge(1, 0, v6(16'h2001, 16'h0db8, 16'h0077, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0002), 128, 0,
          "delete in a sparse node, reserve lent");
    squeeze = 0;

    // Long entries in group steps
    merge(0, 0, v6(16'h2000), 8, 80, "long /8 add over 4 groups");
    merge(0, 1, v6(16'h4000), 6, 81, "long /6 add over 16 groups");
    merge(1, 0, v6(16'h2000), 8, 0, "long /8 delete");
    begin
      route_s shorts[$];
      shorts.push_back('{prefix: v6(16'h3003, 16'h0001), len: 48, nh: 90});
      shorts.push_back('{prefix: v6(16'h3003, 16'h0001, 16'h0100), len: 56, nh: 93});
      shorts.push_back('{prefix: v6(16'h3000, 16'h0002), len: 32, nh: 91});
      shorts.push_back('{prefix: v6(16'h3001, 16'h0002, 16'h0003, 16'h0004), len: 64, nh: 92});
      credits_to_deletes = 1;
      long_with_rounds(0, 0, v6(16'h3000), 8, 94, shorts, "long /8 add with short adds in its rounds");
      shorts.delete();
      shorts.push_back('{prefix: v6(16'h2001, 16'h0db8, 16'h0001, 16'h0300), len: 64, nh: -1});
      shorts.push_back('{prefix: v6(16'h3004, 16'h0006), len: 40, nh: 96});
      shorts.push_back('{prefix: v6(16'h2001, 16'h0db8, 16'h0001, 16'h0400), len: 64, nh: -1});
      long_with_rounds(0, 0, v6(16'h4400), 8, 97, shorts, "long /8 add with short deletes in its rounds");
      credits_to_deletes = 0;
      shorts.delete();
      shorts.push_back('{prefix: v6(16'h3002, 16'h0005), len: 40, nh: 95});
      long_with_rounds(1, 0, v6(16'h3000), 8, 0, shorts, "long /8 delete with a short add in its rounds");

      // Level-1 routes deleted inside a long add, falling back to it, in
      // groups that its steps have not reached and in one they have
      merge(0, 0, v6(16'h5040), 12, 100, "/12 in the second group of a /9");
      shorts.delete();
      shorts.push_back('{prefix: v6(16'h5040), len: 12, nh: -1});
      long_with_rounds(0, 0, v6(16'h5000), 9, 101, shorts, "long /9 add, its /12 deleted before the step");
      merge(0, 0, v6(16'h63c5), 16, 102, "/16 in the last group of a /6");
      merge(0, 0, v6(16'h6000), 12, 103, "/12 in the first group of a /6");
      shorts.delete();
      shorts.push_back('{prefix: v6(16'h63c5), len: 16, nh: -1});
      shorts.push_back('{prefix: v6(16'h6000), len: 12, nh: -1});
      long_with_rounds(0, 0, v6(16'h6000), 6, 104, shorts, "long /6 add, its /16 and /12 deleted");
    end

    // Covers of many nodes below one route: 128 /64s parting at byte 6, then
    // a /49 over all of them
    for (int k = 0; k < 128; k++) begin
      merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0005, 16'(k << 8)), 64, 200 + k, "/64 below a dense branch node");
    end
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0005), 49, 199, "/49 over 128 nodes");
    merge(0, 1, v6(16'h2001, 16'h0db8, 16'h0005), 49, 198, "/49 modify over 128 nodes");
    merge(1, 1, v6(16'h2001, 16'h0db8, 16'h0005), 49, 0, "/49 delete over 128 nodes");

    // Random churn under a few sites
    for (int k = 0; k < RANDOM_OPS; k++) begin
      int                   vrf;
      int                   len;
      bit           [127:0] prefix;
      automatic int         lens   [14] = '{0, 9, 14, 16, 20, 32, 40, 48, 56, 60, 64, 72, 127, 128};
      vrf = $urandom_range(NUM_VRF - 1);
      len = lens[$urandom_range(13)];
      prefix = {16'h2001, 16'h0db8, 14'h0, 2'($urandom), 12'h0, 4'($urandom), 8'($urandom), $urandom, $urandom};
      prefix[63:0] = ($urandom_range(3) == 0) ? {$urandom, $urandom} : {60'h0, 4'($urandom)};
      squeeze     = ($urandom_range(2) == 0);
      home_random = 1;
      if ((routes[vrf].size() != 0) && ($urandom_range(2) == 0)) begin
        int pick;
        pick = $urandom_range(routes[vrf].size() - 1);
        merge(1, vrf, routes[vrf][pick].prefix, routes[vrf][pick].len, 0, "random delete");
      end else begin
        merge(0, vrf, prefix, len, $urandom_range(1000), "random add");
      end
    end

    // An aggregate above a longer route, deleted first and last, then with a
    // branch node between them, then routes at several stages of one path
    // deleted in random order. Each case leaves the VRF's pools as it found them.
    squeeze = 0;
    begin
      bit          [127:0] aggregate;
      bit          [127:0] longer;
      bit          [127:0] sibling;
      int unsigned         baseline     [L6_NUM_POOLS];
      int                  path_lengths [$];
      aggregate = v6(16'h648f, 16'h534d, 16'hebe7);
      longer    = v6(16'h648f, 16'h534d, 16'hebe7, 16'h3434, 16'h7c56, 16'hbd26, 16'h7000);
      sibling   = v6(16'h648f, 16'h534d, 16'hebe7, 16'h3434, 16'h7d56, 16'hbd26, 16'h7000);

      for (int first = 1; first >= 0; first--) begin
        count_held(1, baseline);
        merge(0, 1, longer, 100, 300, "/100 for the aggregate above");
        merge(0, 1, aggregate, 48, 301, "/48 above the /100, held as its cover");
        if (first) begin
          merge(1, 1, aggregate, 48, 0, "/48 delete, unchanged node collapses");
          merge(1, 1, longer, 100, 0, "/100 delete after its aggregate");
        end else begin
          merge(1, 1, longer, 100, 0, "/100 delete below its aggregate");
          merge(1, 1, aggregate, 48, 0, "/48 delete, node removed");
        end
        check_pools(1, baseline, first ? "aggregate deleted first" : "aggregate deleted last");
      end

      count_held(1, baseline);
      merge(0, 1, longer, 100, 304, "/100 for a branch node");
      merge(0, 1, sibling, 100, 305, "/100 parting at byte 8");
      merge(0, 1, aggregate, 48, 306, "/48 above the branch node");
      merge(1, 1, aggregate, 48, 0, "/48 delete, node over the branch collapses");
      merge(1, 1, longer, 100, 0, "/100 delete, branch node collapses");
      merge(1, 1, sibling, 100, 0, "last /100 delete");
      check_pools(1, baseline, "aggregate over a branch node");

      path_lengths = '{48, 56, 64, 72, 88, 100};
      for (int round = 0; round < 4; round++) begin
        count_held(1, baseline);
        path_lengths.shuffle();
        foreach (path_lengths[i]) merge(0, 1, longer, path_lengths[i], 310 + i, "route on one path");
        path_lengths.shuffle();
        foreach (path_lengths[i]) merge(1, 1, longer, path_lengths[i], 0, "route on one path, delete");
        check_pools(1, baseline, "routes of one path deleted in random order");
      end
    end

    // Route counts of a /24 delete and the /20 add it falls back to, both
    // committed before either is offered. The pair is offered in both orders,
    // and then with the add overwritten by a delete of the /20 after the /24
    // delete retires, during its merge, before its offer, and before its offer
    // with the /20 offered first.
    begin
      bit          [127:0] wide;
      bit          [127:0] narrow;
      int unsigned         baseline [L6_NUM_POOLS];
      int                  wide_idx;
      int                  narrow_idx;
      wide   = v6(16'h7a01, 16'h2000);
      narrow = v6(16'h7a01, 16'h2300);
      if (find_route(0, '0, 0) >= 0) merge(1, 0, '0, 0, 0, "default route delete before the count pairs");

      for (int order = 0; order < 6; order++) begin
        count_held(0, baseline);
        merge(0, 0, narrow, 24, 400 + order, "/24 for a pair committed ahead");
        begin_ahead(0);
        @(negedge clk);
        wide_idx = commit_ahead(0, 0, wide, 20, 410 + order);
        @(negedge clk);
        narrow_idx = commit_ahead(1, 0, narrow, 24, 0);
        case (order)
          0: begin
            offer_ahead(narrow_idx, "/24 delete ahead of its fallback's add");
            offer_ahead(wide_idx, "/20 add after the delete inside it");
          end
          1: begin
            offer_ahead(wide_idx, "/20 add ahead of the delete inside it");
            offer_ahead(narrow_idx, "/24 delete after its fallback's add");
          end
          2: begin
            offer_ahead(narrow_idx, "/24 delete, its fallback's add then deleted");
            @(negedge clk);
            void'(commit_ahead(1, 0, wide, 20, 0));
            offer_ahead(wide_idx, "/20 delete over its add, /24 retired");
          end
          3: begin
            fork
              offer_ahead(narrow_idx, "/24 delete, its fallback deleted in merge");
              begin
                @(posedge clk iff merge_delta_take);
                repeat (8) @(negedge clk);
                void'(commit_ahead(1, 0, wide, 20, 0));
              end
            join
            offer_ahead(wide_idx, "/20 delete over its add, /24 in merge");
          end
          default: begin
            @(negedge clk);
            void'(commit_ahead(1, 0, wide, 20, 0));
            if (order == 4) begin
              offer_ahead(narrow_idx, "/24 delete, its fallback deleted ahead");
              offer_ahead(wide_idx, "/20 delete over its add, /24 pending");
            end else begin
              offer_ahead(wide_idx, "/20 delete over its add, ahead of the /24");
              offer_ahead(narrow_idx, "/24 delete after the /20 delete");
            end
          end
        endcase
        end_ahead();
        if (find_route(0, wide, 20) >= 0) merge(1, 0, wide, 20, 0, "/20 delete after the pair");
        check_pools(0, baseline, "pair committed ahead");
      end
    end

    // Routes whose positions are all held by longer routes of their stage
    hidden_route(1, v6(16'h7b01, 16'h2000), 20, 21, 1, "/20 under both /21s");
    hidden_route(1, v6(16'h7b01, 16'h2000), 20, 21, 0, "/20 ahead of both /21s");
    hidden_route(1, v6(16'h7b04), 14, 16, 1, "/14 under four /16s");
    hidden_route(1, v6(16'h8000), 5, 6, 1, "/5 under both /6s");
    hidden_route(1, v6(16'h7b02, 16'h0db8, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0004), 127, 128, 1,
                 "/127 under both /128s");

    // Routes split exactly by their halves, with their deletes committed
    // ahead of their merge: at level 1 and in a chunk, with no fallback and
    // with an outer route of the same stage, in every offer order
    for (int outer = 0; outer < 2; outer++) begin
      for (int order = 0; order < 3; order++) begin
        split_route(0, v6(16'h4600), 15, outer ? 14 : -1,
                    v6(16'h7e01, 16'h0db8, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0001), order,
                    $sformatf("level-1 /15 split, outer %0d, order %0d", outer, order));
        split_route(0, v6(16'h7d01, 16'h0db8), 31, outer ? 30 : -1,
                    v6(16'h7e01, 16'h0db8, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0002), order,
                    $sformatf("/31 split, outer %0d, order %0d", outer, order));
      end
    end

    // Covers of a node that a route node is inserted above, with the routes
    // deleted in both orders
    for (int middle = 0; middle < 2; middle++) begin
      for (int backwards = 0; backwards < 2; backwards++) begin
        route_s list[$];
        list.delete();
        list.push_back('{prefix: v6(16'h7c00), len: 10, nh: 700});
        list.push_back('{prefix: v6(16'h7c00), len: 12, nh: 701});
        list.push_back('{prefix: v6(16'h7c01, 16'h0db8, 16'h0001), len: 48, nh: 702});
        list.push_back('{prefix: v6(16'h7c01, 16'h0db8) & mask_of(middle ? 26 : 29), len: middle ? 26 : 29,
                         nh: 703});
        list.push_back('{prefix: v6(16'h7c01, 16'h0d80), len: 25, nh: 704});
        add_then_delete(1, list, backwards, $sformatf("cover above, /%0d node", middle ? 26 : 29));
      end
    end

    $display("entries %0d, tokens %0d, longest merge %0d cycles, lookups through merges %0d", entry_count,
             token_count, merge_cycles_max, flight_probes);
    squeeze = 0;
    while (flight_active[0] || flight_active[1]) @(posedge clk);
    $display("reserve pages lent %0d, returned by copy-back %0d, blocks reused after reclaim %0d", lends, returns,
             reuses);
    $display("hold pages passed to a long add %0d, credits to a long add %0d", passes, long_credits);
    $display("cases: rebuild %0d, new node %0d, node above %0d, branch %0d, parent rebuild %0d, removal %0d,",
             seen_rebuild, seen_new, seen_above, seen_branch, seen_parent, seen_removal);
    $display("       collapse %0d, one-pointer node kept %0d, sparse to dense %0d, cover writes %0d", seen_collapse,
             seen_kept, seen_dense, seen_covers);
    $display("       copy-back of a group segment %0d, sparse segment %0d, dense segment %0d, chunk %0d",
             seen_move_group, seen_move_segment, seen_move_dense, seen_move_chunk);
    if ((seen_rebuild == 0) || (seen_new == 0) || (seen_above == 0) || (seen_branch == 0) || (seen_parent == 0) ||
        (seen_removal == 0) || (seen_collapse == 0) || (seen_kept == 0) || (seen_dense == 0) || (seen_covers == 0) ||
        (seen_move_group == 0) || (seen_move_segment == 0) || (seen_move_dense == 0) || (seen_move_chunk == 0) ||
        (passes == 0) || (long_credits == 0)) begin
      $error("a merge case was never reached");
      errors++;
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (errors != 0) begin
      $error("lpm6 merge bench: %0d errors", errors);
    end else begin
      $display("lpm6 merge bench: PASS");
    end
    $finish;
  end

endmodule
