// =============================================================================
// tb_merge_alloc.svh : allocator model and allocation monitor
// =============================================================================

  // ===========================================================================
  // Allocator model, exact-class free lists with reclaim delay
  // ===========================================================================

  typedef struct {
    int              pool;
    int              size_class;
    int              addr;
    longint unsigned due;
  } reclaim_t;

  int       bump [NUM_POOLS];
  int       free_list [NUM_POOLS][8][$];
  int       live_class [NUM_POOLS][int];
  bit       live_word [NUM_POOLS][int];
  reclaim_t reclaim [$];
  int       alloc_wait;
  int       alloc_pending_addr;
  int       alloc_count;
  int       free_count;
  bit       alloc_pending_page;

  // Hold pages of each entry taken, less the fresh pages answered under it
  typedef int pool_count_t [NUM_POOLS];
  pool_count_t hold_expect [int unsigned];
  pool_count_t hold_first [int unsigned];
  bit          hold_charged [int unsigned];
  int unsigned hold_vrf [int unsigned];
  int          release_count;

  function automatic int pool_of_ram(input int ram);
    case (ram)
      RAM_LF1:  return POOL_LF1;
      RAM_C2:   return POOL_C2;
      RAM_COV2: return POOL_C2;
      RAM_LF2:  return POOL_LF2;
      RAM_C3:   return POOL_C3;
      RAM_COV3: return POOL_C3;
      RAM_LF3:  return POOL_LF3;
      default:  return -1;
    endcase
  endfunction

  // Writes other than commits must land in live blocks
  function automatic void check_write(input int ram, input int addr);
    int pool;
    pool = pool_of_ram(ram);
    if (pool < 0) begin
      return;
    end
    if ((ram == RAM_COV2) || (ram == RAM_COV3)) begin
      if (!live_class[pool].exists(addr)) begin
        fail($sformatf("cover write to chunk %0d that is not allocated (RAM %0d)", addr, ram));
      end
    end else if (!live_word[pool].exists(addr)) begin
      fail($sformatf("write to RAM %0d address %0d outside any live block", ram, addr));
    end
  endfunction

  // Handshake monitor, shared by the model and the real allocator
  int request_pool;
  int request_class;

  always @(posedge clk) begin
    if (rst_n && merge_alloc_req_valid && alloc_merge_req_ready) begin
      if ((merge_alloc_req.size_class > POOL_TOP[merge_alloc_req.pool]) || (merge_alloc_req.vrf >= NUM_VRF)) begin
        fail($sformatf("bad allocation request pool %0d class %0d", merge_alloc_req.pool,
                       merge_alloc_req.size_class));
      end
      request_pool  = merge_alloc_req.pool;
      request_class = merge_alloc_req.size_class;
      alloc_count++;
    end
    if (rst_n && alloc_merge_rsp_valid) begin
      for (int w = 0; w < (1 << request_class); w++) begin
        if (live_word[request_pool].exists(alloc_merge_rsp_addr + w)) begin
          fail($sformatf("pool %0d address %0d handed out while live", request_pool, alloc_merge_rsp_addr + w));
        end
        live_word[request_pool][alloc_merge_rsp_addr+w] = 1'b1;
      end
      if ((alloc_merge_rsp_addr % (1 << request_class)) != 0) begin
        fail($sformatf("pool %0d block %0d not aligned to its class", request_pool, alloc_merge_rsp_addr));
      end
      live_class[request_pool][alloc_merge_rsp_addr] = request_class;
      if (alloc_merge_rsp_page) begin
        automatic int unsigned owner = u_dut.u_step.entry_idx_q;
        if (hold_expect[owner][request_pool] <= 0) begin
          fail($sformatf("pool %0d fresh page answered with no hold left", request_pool));
        end
        hold_expect[owner][request_pool]--;
      end
    end
    if (rst_n && merge_delta_take) begin
      hold_charged[delta_merge_idx] = delta_merge_charged;
      hold_vrf[delta_merge_idx] = delta_merge_route.vrf;
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        hold_expect[delta_merge_idx][pool] = delta_merge_charged ? int'(hold_pages(delta_merge_route.len)[pool]) : 0;
        hold_first[delta_merge_idx][pool]  = hold_expect[delta_merge_idx][pool];
      end
    end

    // A page that comes back whole refills the hold of the running entry, or
    // of the held long entry of the same VRF, up to its first size
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (rst_n && alloc_merge_credit[pool]) begin
        automatic int unsigned owner = u_dut.u_step.entry_charged_q ? u_dut.u_step.entry_idx_q : u_dut.u_step.long_idx_q;
        if (!merge_alloc_credit_valid[pool]) begin
          fail($sformatf("pool %0d refills a hold that did not ask for it", pool));
        end else if (hold_expect[owner][pool] >= hold_first[owner][pool]) begin
          fail($sformatf("pool %0d refills a full hold", pool));
        end else begin
          hold_expect[owner][pool]++;
        end
      end
    end
    if (rst_n && merge_delta_retire) begin
      if (merge_alloc_release_valid != hold_charged[merge_delta_retire_idx]) begin
        fail($sformatf("hold release %0d at the retirement of an entry charged %0d", merge_alloc_release_valid,
                       hold_charged[merge_delta_retire_idx]));
      end
    end else if (rst_n && merge_alloc_release_valid) begin
      fail("hold release without a retirement");
    end
    if (rst_n && merge_alloc_release_valid) begin
      automatic int unsigned long_idx = u_dut.u_step.long_idx_q;
      automatic bit          pass_on = u_dut.u_step.long_held_q && !u_dut.u_step.entry_long_q &&
                                       hold_charged.exists(long_idx) && hold_charged[long_idx] &&
                                       (hold_vrf[long_idx] == hold_vrf[merge_delta_retire_idx]);
      release_count++;
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        // The unused hold of a short add passes to the held long add of its VRF
        if (pass_on) begin
          automatic int room  = hold_first[long_idx][pool] - hold_expect[long_idx][pool];
          automatic int moved = (hold_expect[merge_delta_retire_idx][pool] < room) ?
                                hold_expect[merge_delta_retire_idx][pool] : room;
          hold_expect[long_idx][pool] += moved;
          hold_expect[merge_delta_retire_idx][pool] -= moved;
        end
        if (int'(merge_alloc_release_pages[pool]) != hold_expect[merge_delta_retire_idx][pool]) begin
          fail($sformatf("pool %0d releases %0d hold pages, expected %0d", pool, merge_alloc_release_pages[pool],
                         hold_expect[merge_delta_retire_idx][pool]));
        end
      end
    end
    if (rst_n && merge_alloc_free_valid && alloc_merge_free_ready) begin
      automatic int pool = merge_alloc_free.pool;
      automatic int addr = merge_alloc_free.addr;
      if ((pool == POOL_LF1) && (addr == 0)) begin
        fail("free of LF1 word 0");
      end else if (!live_class[pool].exists(addr)) begin
        fail($sformatf("free of pool %0d address %0d that is not allocated", pool, addr));
      end else if (live_class[pool][addr] != merge_alloc_free.size_class) begin
        fail($sformatf("free of pool %0d address %0d with class %0d, allocated as %0d", pool, addr,
                       merge_alloc_free.size_class, live_class[pool][addr]));
      end else begin
        for (int w = 0; w < (1 << live_class[pool][addr]); w++) begin
          live_word[pool].delete(addr + w);
        end
        live_class[pool].delete(addr);
        reclaim.push_back('{pool: pool, size_class: merge_alloc_free.size_class, addr: addr,
                            due: cycle + RECLAIM_DELAY});
        free_count++;
      end
    end
  end

  bit stall_coin;
  always @(posedge clk) stall_coin <= ($urandom % 3) == 0;

`ifdef MERGE_REAL_ALLOC
  logic                                           alloc_init_done;
  logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] pool_limit;
  logic                                           alloc_ready_raw;
  logic                                           free_ready_raw;

  always_comb begin
    for (int v = 0; v < MAX_VRF; v++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        pool_limit[v][pool] = WORDS_W'(POOL_WORDS[pool]);
      end
    end
  end

  chn_alloc #(
    .NUM_VRF   (NUM_VRF),
    .LF1_WORDS (POOL_WORDS[POOL_LF1]),
    .C2_WORDS  (POOL_WORDS[POOL_C2]),
    .LF2_WORDS (POOL_WORDS[POOL_LF2]),
    .C3_WORDS  (POOL_WORDS[POOL_C3]),
    .LF3_WORDS (POOL_WORDS[POOL_LF3])
  ) u_alloc (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .init_done                 (alloc_init_done),
    .cfg_pool_min              ('0),
    .cfg_pool_max              (pool_limit),
    .upd_alloc_charge_valid    (1'b0),
    .upd_alloc_charge_vrf      ('0),
    .upd_alloc_charge_len      ('0),
    .alloc_upd_charge_done     (),
    .alloc_upd_charge_code     (),
    .merge_alloc_release_valid (merge_alloc_release_valid),
    .merge_alloc_release_vrf   (merge_alloc_release_vrf),
    .merge_alloc_release_pages (merge_alloc_release_pages),
    .merge_alloc_req_valid     (merge_alloc_req_valid),
    .alloc_merge_req_ready     (alloc_ready_raw),
    .merge_alloc_req           (merge_alloc_req),
    .alloc_merge_rsp_valid     (alloc_merge_rsp_valid),
    .alloc_merge_rsp_addr      (alloc_merge_rsp_addr),
    .alloc_merge_rsp_page      (alloc_merge_rsp_page),
    .alloc_merge_rsp_lent      (alloc_merge_rsp_lent),
    .alloc_merge_lent          (alloc_merge_lent),
    .alloc_merge_quiet         (alloc_merge_quiet),
    .merge_alloc_credit_valid  (merge_alloc_credit_valid),
    .merge_alloc_credit_vrf    (merge_alloc_credit_vrf),
    .alloc_merge_credit        (alloc_merge_credit),
    .merge_alloc_free_valid    (merge_alloc_free_valid && alloc_merge_free_ready),
    .alloc_merge_free_ready    (free_ready_raw),
    .merge_alloc_free          (merge_alloc_free),
    .alloc_regs_vrf_live       (),
    .alloc_regs_vrf_charged    (),
    .alloc_regs_pool_free      (),
    .alloc_regs_pool_live      (),
    .alloc_regs_pool_charged   ()
  );

  assign alloc_merge_req_ready  = alloc_ready_raw;
  assign alloc_merge_free_ready = free_ready_raw;
  assign alloc_init              = alloc_init_done;
`else
  // A block that opens a page from the bump region counts as a fresh page
  function automatic int take_block(input int pool, input int size_class, output bit fresh);
    int addr;
    fresh = 1'b0;
    if (free_list[pool][size_class].size() > 0) begin
      addr = free_list[pool][size_class].pop_front();
    end else begin
      addr = ((bump[pool] + (1 << size_class) - 1) >> size_class) << size_class;
      bump[pool] = addr + (1 << size_class);
      fresh = (addr % (1 << POOL_TOP[pool])) == 0;
      if (bump[pool] > POOL_WORDS[pool]) begin
        fail($sformatf("pool %0d exhausted", pool));
      end
    end
    return addr;
  endfunction

  assign alloc_merge_req_ready  = (alloc_wait < 0) && !(token_random && stall_coin);
  assign alloc_merge_free_ready = !(token_random && stall_coin);
  assign alloc_init              = 1'b1;
  assign alloc_merge_rsp_lent    = 1'b0;
  assign alloc_merge_lent        = '0;
  assign alloc_merge_credit      = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_wait            <= -1;
      alloc_merge_rsp_valid <= 1'b0;
      alloc_merge_rsp_addr  <= '0;
      alloc_merge_rsp_page  <= 1'b0;
      alloc_merge_quiet     <= 1'b1;
    end else begin
      alloc_merge_rsp_valid <= 1'b0;
      alloc_merge_rsp_page  <= 1'b0;
      if (merge_alloc_req_valid && alloc_merge_req_ready) begin
        alloc_pending_addr = take_block(merge_alloc_req.pool, merge_alloc_req.size_class, alloc_pending_page);
        alloc_pending_page &= merge_alloc_req.mode == ALLOC_HOLD;
        alloc_wait <= 1 + ($urandom % ALLOC_LATENCY);
      end else if (alloc_wait > 0) begin
        alloc_wait <= alloc_wait - 1;
      end else if (alloc_wait == 0) begin
        alloc_merge_rsp_valid <= 1'b1;
        alloc_merge_rsp_addr  <= POOL_ADDR_W'(alloc_pending_addr);
        alloc_merge_rsp_page  <= alloc_pending_page;
        alloc_wait            <= -1;
      end
      while ((reclaim.size() > 0) && (reclaim[0].due <= cycle)) begin
        free_list[reclaim[0].pool][reclaim[0].size_class].push_back(reclaim[0].addr);
        void'(reclaim.pop_front());
      end
      alloc_merge_quiet <= (reclaim.size() == 0) && !(merge_alloc_free_valid && alloc_merge_free_ready);
    end
  end
`endif

  function automatic int live_blocks(input int pool);
    return live_class[pool].num();
  endfunction
