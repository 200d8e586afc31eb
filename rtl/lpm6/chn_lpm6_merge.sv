// =============================================================================
// chn_lpm6_merge.sv : IPv6 merge engine folding delta entries into the trie
// =============================================================================

module chn_lpm6_merge
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    // Pool sizes are fixed by the allocator, the engine only carries addresses
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned POOL_SHIFT = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Merge tokens
    output logic merge_fe_want,
    input  logic fe_merge_grant,

    // Delta buffer hand-off
    input  logic                              delta_merge_valid,
    input  logic            [DELTA_IDX_W-1:0] delta_merge_idx,
    input  l6_delta_route_t                   delta_merge_route,
    input  logic                              delta_merge_charged,
    output logic                              merge_delta_take,
    output logic                              merge_delta_retire,
    output logic            [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    output logic                              merge_delta_round_start,
    output logic                              merge_delta_long_held,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                              delta_merge_round_done,
    // verilator lint_on UNUSEDSIGNAL

    // Trie RAM request queues
    output l6_ram_req_t [L6_NUM_RAMS-1:0] merge_ram_req,
    input  logic        [L6_NUM_RAMS-1:0] ram_merge_pop,
    input  l6_ram_rsp_t [L6_NUM_RAMS-1:0] ram_merge_rsp,

    // Allocator
    output logic                              merge_alloc_req_valid,
    input  logic                              alloc_merge_req_ready,
    output l6_alloc_req_t                     merge_alloc_req,
    input  logic                              alloc_merge_rsp_valid,
    input  logic           [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                              alloc_merge_rsp_page,
    input  logic                              alloc_merge_rsp_lent,
    input  logic           [L6_NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                              alloc_merge_quiet,
    input  logic           [L6_NUM_POOLS-1:0] alloc_merge_credit,
    output logic                              merge_alloc_free_valid,
    input  logic                              alloc_merge_free_ready,
    output l6_free_req_t                      merge_alloc_free,
    output logic                              merge_alloc_release_valid,
    output logic           [       VRF_W-1:0] merge_alloc_release_vrf,
    output l6_pool_pages_t                    merge_alloc_release_pages,
    output logic           [L6_NUM_POOLS-1:0] merge_alloc_credit_valid,
    output logic           [       VRF_W-1:0] merge_alloc_credit_vrf,

    // Registers
    output logic             merge_regs_done,
    output logic             merge_regs_route_valid,
    output logic [VRF_W-1:0] merge_regs_route_vrf,
    output logic             merge_regs_route_add
);

  localparam int unsigned REQ_W = $bits(l6_ram_req_t) - 1;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                                         seq_ramq_push_valid;
  m6_access_t                                                   seq_ramq_push;
  logic                                                         cover_ramq_push_valid;
  m6_access_t                                                   cover_ramq_push;
  logic             [                1:0]                       store_ramq_push_valid;
  m6_access_t       [                1:0]                       store_ramq_push;
  logic             [    L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_count;
  logic             [    L6_NUM_RAMS-1:0]                       ramq_empty;
  logic                                                         ramq_idle;
  logic             [    L6_NUM_RAMS-1:0]                       ramq_push_valid;
  logic             [    L6_NUM_RAMS-1:0][           REQ_W-1:0] ramq_push_data;
  // Every source pushes only where the queue count shows room
  // verilator lint_off UNUSEDSIGNAL
  logic             [    L6_NUM_RAMS-1:0]                       ramq_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                         token_quiet;
  logic                                                         token_commit_ok;

  logic                                                         intake_seq_start;
  l6_delta_route_t                                              entry_q;
  logic                                                         seq_intake_done;
  logic                                                         seq_intake_present;

  m6_walk_t                                                     seq_commit_walk;
  logic                                                         commit_seq_collapse;
  logic                                                         commit_seq_child_keep;
  logic                                                         commit_seq_child_done;
  logic                                                         commit_seq_child_read_valid;
  m6_access_t                                                   commit_seq_child_read;
  logic                                                         commit_seq_reloc_pending;

  logic                                                         seq_build_load_valid;
  logic             [     BUF_ADDR_W-1:0]                       seq_build_load_addr;
  logic             [ M6_LEAF_WORD_W-1:0]                       seq_build_load_data;
  logic                                                         seq_build_start;
  m6_build_cfg_t                                                seq_build_cfg;
  logic             [CHUNK_POSITIONS-1:0]                       seq_build_heads_old;
  logic                                                         build_seq_done;
  m6_build_result_t                                             build_result;
  logic             [CHUNK_POSITIONS-1:0]                       build_heads_new;
  logic             [   COUNT_GROUPS-1:0][     POS_COUNT_W-1:0] build_count_before;
  logic             [   SPARSE_HEADS-1:0][          HEAD_W-1:0] build_sparse_head;
  logic                                                         store_build_read_valid;
  logic             [     BUF_ADDR_W-1:0]                       store_build_read_addr;
  logic                                                         build_store_read_valid;
  logic             [ M6_LEAF_WORD_W-1:0]                       build_store_read_data;
  logic                                                         build_cover_push_valid;
  l6_leaf_t                                                     build_cover_push_leaf;

  logic                                                         seq_store_start;
  m6_store_cmd_t                                                seq_store_cmd;
  logic             [                1:0]                       seq_store_free_push;
  l6_free_req_t     [                1:0]                       seq_store_free;
  logic                                                         store_seq_done;
  l6_leaf_t                                                     store_seq_pointer;
  code_word_t                                                   store_seq_group_word;
  l6_pool_t                                                     store_alloc_pool;
  logic             [        CLASS_W-1:0]                       store_alloc_class;

  logic                                                         seq_store_step;
  m6_reloc_t                                                    store_seq_reloc;
  logic                                                         seq_reloc_start;
  m6_reloc_t                                                    seq_reloc_rec;
  logic                                                         reloc_seq_done;
  logic                                                         reloc_busy;
  logic                                                         reloc_ramq_push_valid;
  m6_access_t                                                   reloc_ramq_push;
  logic                                                         reloc_alloc_req_valid;
  l6_pool_t                                                     reloc_alloc_pool;
  logic             [        CLASS_W-1:0]                       reloc_alloc_class;
  logic                                                         reloc_alloc_free_valid;
  l6_free_req_t                                                 reloc_alloc_free;
  logic                                                         store_alloc_req_valid;
  logic                                                         store_alloc_free_valid;
  l6_free_req_t                                                 store_alloc_free;
  logic                                                         seq_cover_start;
  logic                                                         seq_cover_drop;
  m6_build_cfg_t                                                seq_cover_cfg;
  logic                                                         cover_seq_busy;
  logic                                                         cover_seq_present;

  // ===========================================================================
  // Intake and retirement
  // ===========================================================================

  // Running entry
  logic                                                         busy_q;
  logic             [    DELTA_IDX_W-1:0]                       entry_idx_q;
  logic                                                         entry_charged_q;
  l6_pool_pages_t                                               hold_left_q;
  l6_pool_pages_t                                               hold_first_q;
  logic             [     G1_INDEX_W-1:0]                       group_q;
  logic             [       G1_INDEX_W:0]                       groups_left_q;
  logic                                                         entry_long;
  logic                                                         entry_last;
  logic                                                         entry_present;

  // Long entry held between its group steps
  logic                                                         long_held_q;
  logic                                                         long_suspended_q;
  l6_delta_route_t                                              long_entry_q;
  logic             [    DELTA_IDX_W-1:0]                       long_idx_q;
  logic                                                         long_charged_q;
  l6_pool_pages_t                                               long_hold_q;
  l6_pool_pages_t                                               long_first_q;
  logic             [     G1_INDEX_W-1:0]                       long_group_q;
  logic             [       G1_INDEX_W:0]                       long_left_q;
  logic                                                         long_present;
  logic                                                         resume;
  logic             [                1:0]                       round_wait_q;
  logic                                                         step_end;

  // Groups of a long entry
  logic             [     G1_INDEX_W-1:0]                       offer_group;
  logic             [       G1_INDEX_W:0]                       offer_groups;

  assign offer_group = delta_merge_route.prefix[L6_ADDR_W-1-:G1_INDEX_W] &
                       ~(G1_INDEX_W'(10'h3ff) >> delta_merge_route.len);
  assign offer_groups = l6_long_entry(
      delta_merge_route.len
  ) ? ((G1_INDEX_W + 1)'(1) << (L6_LEN_W'(G1_INDEX_W) - delta_merge_route.len)) : (G1_INDEX_W + 1)'(1);

  assign entry_long = l6_long_entry(entry_q.len);
  assign entry_last = groups_left_q == (G1_INDEX_W + 1)'(1);
  assign entry_present = entry_long ? long_present : seq_intake_present;

  // A long entry resumes once the round that its last step started is over.
  // The buffer judges a round two cycles after its start, so its done flag is
  // read only from the third cycle.
  assign resume = init_done && !busy_q && long_suspended_q && (round_wait_q == '0) && delta_merge_round_done;
  assign merge_delta_take = init_done && !busy_q && !resume && delta_merge_valid;
  assign step_end = seq_intake_done && entry_long && !entry_last;
  assign merge_delta_retire = seq_intake_done && !step_end;
  assign merge_delta_retire_idx = entry_idx_q;
  assign merge_delta_round_start = seq_intake_done && entry_long;
  assign merge_delta_long_held = long_held_q;

  // Unused hold pages of a short add go to a suspended long add of its VRF up
  // to that add's first hold, and the rest back to the allocator
  logic           long_add_held;
  l6_pool_pages_t hold_pass;

  assign long_add_held = long_suspended_q && long_charged_q && (long_entry_q.vrf == entry_q.vrf);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= 1'b0;
      intake_seq_start <= 1'b0;
      entry_q          <= '0;
      entry_idx_q      <= '0;
      entry_charged_q  <= 1'b0;
      hold_left_q      <= '0;
      hold_first_q     <= '0;
      group_q          <= '0;
      groups_left_q    <= '0;
      long_held_q      <= 1'b0;
      long_suspended_q <= 1'b0;
      long_entry_q     <= '0;
      long_idx_q       <= '0;
      long_charged_q   <= 1'b0;
      long_hold_q      <= '0;
      long_first_q     <= '0;
      long_group_q     <= '0;
      long_left_q      <= '0;
      round_wait_q     <= '0;
    end else begin
      intake_seq_start <= merge_delta_take || resume;

      if (merge_delta_round_start) begin
        round_wait_q <= 2'd3;
      end else if (round_wait_q != '0) begin
        round_wait_q <= round_wait_q - 1'b1;
      end

      if (merge_delta_take) begin
        busy_q          <= 1'b1;
        entry_q         <= delta_merge_route;
        entry_idx_q     <= delta_merge_idx;
        entry_charged_q <= delta_merge_charged;
        hold_left_q     <= delta_merge_charged ? l6_hold_pages(delta_merge_route.len) : '0;
        hold_first_q    <= delta_merge_charged ? l6_hold_pages(delta_merge_route.len) : '0;
        group_q         <= offer_group;
        groups_left_q   <= offer_groups;
        if (l6_long_entry(delta_merge_route.len)) begin
          long_held_q <= 1'b1;
        end
      end else if (resume) begin
        busy_q           <= 1'b1;
        long_suspended_q <= 1'b0;
        entry_q          <= long_entry_q;
        entry_idx_q      <= long_idx_q;
        entry_charged_q  <= long_charged_q;
        hold_left_q      <= long_hold_q;
        hold_first_q     <= long_first_q;
        group_q          <= long_group_q;
        groups_left_q    <= long_left_q;
      end else if (step_end) begin
        // Suspend at the next group, so the round's short entries run whole
        busy_q           <= 1'b0;
        long_suspended_q <= 1'b1;
        long_entry_q     <= entry_q;
        long_idx_q       <= entry_idx_q;
        long_charged_q   <= entry_charged_q;
        long_hold_q      <= hold_left_q;
        long_first_q     <= hold_first_q;
        long_group_q     <= group_q + 1'b1;
        long_left_q      <= groups_left_q - 1'b1;
      end else if (seq_intake_done) begin
        busy_q <= 1'b0;
        if (entry_long) begin
          long_held_q <= 1'b0;
        end
      end

      // Pages taken from the hold, and whole pages the allocator gives back to it.
      // Neither can arrive in the cycle an entry is taken or resumed.
      for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
        if (!merge_delta_take && !resume) begin
          hold_left_q[pool] <= hold_left_q[pool] + L6_HOLD_W'(alloc_merge_credit[pool] && entry_charged_q) -
            L6_HOLD_W'(alloc_merge_rsp_valid && alloc_merge_rsp_page && (store_alloc_pool == l6_pool_t'(pool)) &&
                       (hold_left_q[pool] != '0));
        end

        // A suspended long add takes the refill while a delete of its VRF
        // runs, and the unused hold of a short add of its VRF that retires
        if (long_add_held) begin
          long_hold_q[pool] <= long_hold_q[pool] + L6_HOLD_W'(alloc_merge_credit[pool] && !entry_charged_q) +
                               hold_pass[pool];
        end
      end
    end
  end

  // Unused hold pages go back when the entry retires
  assign merge_alloc_release_valid = merge_delta_retire && entry_charged_q;
  assign merge_alloc_release_vrf   = entry_q.vrf;
  always_comb begin
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      logic [L6_HOLD_W-1:0] room;
      room            = (long_first_q[pool] > long_hold_q[pool]) ? long_first_q[pool] - long_hold_q[pool] : '0;
      hold_pass[pool] = '0;
      if (merge_delta_retire && !entry_long && entry_charged_q && long_add_held) begin
        hold_pass[pool] = (hold_left_q[pool] < room) ? hold_left_q[pool] : room;
      end
    end
  end

  always_comb begin
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      merge_alloc_release_pages[pool] = hold_left_q[pool] - hold_pass[pool];
    end
  end
  // The hold is refilled up to its first size while the entry runs
  always_comb begin
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      merge_alloc_credit_valid[pool] = busy_q && !seq_intake_done &&
                                       ((entry_charged_q && (hold_left_q[pool] < hold_first_q[pool])) ||
                                        (!entry_charged_q && long_add_held &&
                                         (long_hold_q[pool] < long_first_q[pool])));
    end
  end
  assign merge_alloc_credit_vrf = entry_q.vrf;

  // Route counts. Routes of lengths 1 to 9 span several groups, and their
  // presence is kept per key rather than read from the trie.
  chn_lpm6_merge_long #(
      .NUM_VRF(NUM_VRF)
  ) u_long (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_long_start  (intake_seq_start),
      .intake_long_retire (merge_delta_retire),
      .intake_long_entry  (entry_q),
      .long_intake_present(long_present)
  );

  assign merge_regs_done = merge_delta_retire;
  assign merge_regs_route_valid = merge_delta_retire && (entry_q.del ? entry_present : !entry_present);
  assign merge_regs_route_vrf = entry_q.vrf;
  assign merge_regs_route_add = !entry_q.del;

  // The store's pool is matched against each pool rather than used as an
  // index, because its 5 bits can number past the 29 pools
  logic store_hold_open;

  always_comb begin
    store_hold_open = 1'b0;
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      if (store_alloc_pool == l6_pool_t'(pool)) begin
        store_hold_open = hold_left_q[pool] != '0;
      end
    end
  end

  // The copy-back runs only while the store is idle, so the two never ask together
  assign merge_alloc_req_valid = store_alloc_req_valid || reloc_alloc_req_valid;
  assign merge_alloc_req.vrf = entry_q.vrf;
  assign merge_alloc_req.pool = reloc_busy ? reloc_alloc_pool : store_alloc_pool;
  assign merge_alloc_req.size_class = reloc_busy ? reloc_alloc_class : store_alloc_class;
  assign merge_alloc_req.mode = reloc_busy ? ALLOC_OWN : store_hold_open ? ALLOC_HOLD : ALLOC_RESERVE;
  assign merge_alloc_free_valid = store_alloc_free_valid || reloc_alloc_free_valid;
  assign merge_alloc_free = reloc_busy ? reloc_alloc_free : store_alloc_free;

  // ===========================================================================
  // Tokens in flight
  // ===========================================================================

  logic [M6_FLIGHT_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (fe_merge_grant) begin
      flight_q <= M6_FLIGHT_W'(M6_TOKEN_FLIGHT);
    end else if (flight_q != '0) begin
      flight_q <= flight_q - 1'b1;
    end
  end

  assign token_quiet = (flight_q == '0) && !fe_merge_grant;

  // A token granted before the entry was taken may not have reached a RAM yet,
  // and a lookup accepted behind it, before the entry became visible, would
  // see a write it carries there. Writes that lookups can see therefore wait
  // until every such token has passed the default route RAM.
  logic [M6_FLIGHT_W-1:0] early_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_flight_q <= '0;
    end else if (merge_delta_take || resume) begin
      early_flight_q <= (flight_q > M6_FLIGHT_W'(1)) ? flight_q - 1'b1 : '0;
    end else if (early_flight_q != '0) begin
      early_flight_q <= early_flight_q - 1'b1;
    end
  end

  assign token_commit_ok = early_flight_q == '0;

  // ===========================================================================
  // Sequencer, commits, builder, store and cover rewrite
  // ===========================================================================

  chn_lpm6_merge_seq u_seq (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .intake_seq_start           (intake_seq_start),
      .intake_seq_entry           (entry_q),
      .intake_seq_group           (group_q),
      .seq_intake_done            (seq_intake_done),
      .seq_ramq_push_valid        (seq_ramq_push_valid),
      .seq_ramq_push              (seq_ramq_push),
      .ramq_seq_count             (ramq_count),
      .ram_merge_rsp              (ram_merge_rsp),
      .ramq_seq_idle              (ramq_idle),
      .seq_build_load_valid       (seq_build_load_valid),
      .seq_build_load_addr        (seq_build_load_addr),
      .seq_build_load_data        (seq_build_load_data),
      .seq_build_start            (seq_build_start),
      .seq_build_cfg              (seq_build_cfg),
      .seq_build_heads_old        (seq_build_heads_old),
      .build_seq_done             (build_seq_done),
      .build_seq_result           (build_result),
      .seq_commit_walk            (seq_commit_walk),
      .commit_seq_collapse        (commit_seq_collapse),
      .commit_seq_child_keep      (commit_seq_child_keep),
      .commit_seq_child_done      (commit_seq_child_done),
      .commit_seq_child_read_valid(commit_seq_child_read_valid),
      .commit_seq_child_read      (commit_seq_child_read),
      .commit_seq_reloc_pending   (commit_seq_reloc_pending),
      .store_seq_done             (store_seq_done),
      .store_seq_pointer          (store_seq_pointer),
      .reloc_seq_done             (reloc_seq_done),
      .seq_cover_cfg              (seq_cover_cfg),
      .cover_seq_busy             (cover_seq_busy)
  );

  chn_lpm6_merge_commit u_commit (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_commit_walk            (seq_commit_walk),
      .seq_commit_entry           (entry_q),
      .build_seq_result           (build_result),
      .commit_seq_collapse        (commit_seq_collapse),
      .commit_seq_child_keep      (commit_seq_child_keep),
      .commit_seq_child_done      (commit_seq_child_done),
      .commit_seq_child_read_valid(commit_seq_child_read_valid),
      .commit_seq_child_read      (commit_seq_child_read),
      .commit_seq_reloc_pending   (commit_seq_reloc_pending),
      .ramq_commit_count          (ramq_count),
      .ram_merge_rsp              (ram_merge_rsp),
      .seq_store_start            (seq_store_start),
      .seq_store_step             (seq_store_step),
      .seq_store_cmd              (seq_store_cmd),
      .seq_store_free_push        (seq_store_free_push),
      .seq_store_free             (seq_store_free),
      .store_seq_done             (store_seq_done),
      .store_seq_pointer          (store_seq_pointer),
      .store_seq_group_word       (store_seq_group_word),
      .store_seq_reloc            (store_seq_reloc),
      .seq_reloc_start            (seq_reloc_start),
      .seq_reloc_rec              (seq_reloc_rec),
      .reloc_seq_done             (reloc_seq_done),
      .seq_cover_start            (seq_cover_start),
      .seq_cover_drop             (seq_cover_drop),
      .cover_seq_present          (cover_seq_present),
      .seq_intake_present         (seq_intake_present)
  );

  chn_merge_build #(
      .LEAF_T     (l6_leaf_t),
      .CFG_T      (m6_build_cfg_t),
      .RESULT_T   (m6_build_result_t),
      .PUSH_T     (l6_leaf_t),
      .ROUTE_LEN_W(L6_LEN_W),
      .WORD_W     (M6_LEAF_WORD_W),
      .RULE_T     (m6_mark_rule),
      .COMPRESSED (1'b1)
  ) u_build (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_build_load_valid  (seq_build_load_valid),
      .seq_build_load_addr   (seq_build_load_addr),
      .seq_build_load_data   (seq_build_load_data),
      .seq_build_start       (seq_build_start),
      .seq_build_cfg         (seq_build_cfg),
      .seq_build_heads_old   (seq_build_heads_old),
      .build_seq_done        (build_seq_done),
      .build_seq_result      (build_result),
      .build_seq_heads_new   (build_heads_new),
      .build_seq_count_before(build_count_before),
      .build_seq_sparse_head (build_sparse_head),
      .seq_build_read_valid  (store_build_read_valid),
      .seq_build_read_addr   (store_build_read_addr),
      .build_seq_read_valid  (build_store_read_valid),
      .build_seq_read_data   (build_store_read_data),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_ptr  (build_cover_push_leaf)
  );

  chn_lpm6_merge_store u_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_store_start         (seq_store_start),
      .seq_store_step          (seq_store_step),
      .seq_store_cmd           (seq_store_cmd),
      .seq_store_free_push     (seq_store_free_push),
      .seq_store_free          (seq_store_free),
      .store_seq_done          (store_seq_done),
      .store_seq_pointer       (store_seq_pointer),
      .store_seq_group_word    (store_seq_group_word),
      .store_seq_reloc         (store_seq_reloc),
      .build_store_result      (build_result),
      .build_store_heads_new   (build_heads_new),
      .build_store_count_before(build_count_before),
      .build_store_sparse_head (build_sparse_head),
      .store_build_read_valid  (store_build_read_valid),
      .store_build_read_addr   (store_build_read_addr),
      .build_store_read_valid  (build_store_read_valid),
      .build_store_read_data   (build_store_read_data),
      .store_ramq_push_valid   (store_ramq_push_valid),
      .store_ramq_push         (store_ramq_push),
      .ramq_store_count        (ramq_count),
      .ramq_store_idle         (ramq_idle),
      .token_store_quiet       (token_quiet),
      .token_store_commit_ok   (token_commit_ok),
      .merge_alloc_req_valid   (store_alloc_req_valid),
      .alloc_merge_req_ready   (alloc_merge_req_ready),
      .store_alloc_pool        (store_alloc_pool),
      .store_alloc_class       (store_alloc_class),
      .alloc_merge_rsp_valid   (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr    (alloc_merge_rsp_addr),
      .alloc_merge_rsp_lent    (alloc_merge_rsp_lent),
      .merge_alloc_free_valid  (store_alloc_free_valid),
      .alloc_merge_free_ready  (alloc_merge_free_ready),
      .merge_alloc_free        (store_alloc_free)
  );

  chn_lpm6_merge_reloc u_reloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_reloc_start       (seq_reloc_start),
      .seq_reloc_rec         (seq_reloc_rec),
      .seq_reloc_vrf         (entry_q.vrf),
      .reloc_seq_done        (reloc_seq_done),
      .reloc_busy            (reloc_busy),
      .reloc_ramq_push_valid (reloc_ramq_push_valid),
      .reloc_ramq_push       (reloc_ramq_push),
      .ramq_reloc_count      (ramq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .ramq_reloc_idle       (ramq_idle),
      .alloc_merge_lent      (alloc_merge_lent),
      .alloc_merge_quiet     (alloc_merge_quiet),
      .reloc_alloc_req_valid (reloc_alloc_req_valid),
      .alloc_merge_req_ready (alloc_merge_req_ready),
      .reloc_alloc_pool      (reloc_alloc_pool),
      .reloc_alloc_class     (reloc_alloc_class),
      .alloc_merge_rsp_valid (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr  (alloc_merge_rsp_addr),
      .reloc_alloc_free_valid(reloc_alloc_free_valid),
      .alloc_merge_free_ready(alloc_merge_free_ready),
      .reloc_alloc_free      (reloc_alloc_free)
  );

  chn_lpm6_merge_cover u_cover (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_cover_cfg         (seq_cover_cfg),
      .seq_cover_start       (seq_cover_start),
      .seq_cover_drop        (seq_cover_drop),
      .token_cover_commit_ok (token_commit_ok),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_leaf (build_cover_push_leaf),
      .cover_ramq_push_valid (cover_ramq_push_valid),
      .cover_ramq_push       (cover_ramq_push),
      .ramq_cover_count      (ramq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .cover_seq_busy        (cover_seq_busy),
      .cover_seq_present     (cover_seq_present)
  );

  // ===========================================================================
  // Per-RAM request queues
  // ===========================================================================

  // The sources take turns, so no two of them target one RAM in a cycle
  for (genvar r = 0; r < L6_NUM_RAMS; r++) begin : g_ramq
    // The RAM number only selects the queue
    // verilator lint_off UNUSEDSIGNAL
    m6_access_t push;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      ramq_push_valid[r] = 1'b0;
      push               = '0;
      if (seq_ramq_push_valid && (seq_ramq_push.ram == l6_ram_t'(r))) begin
        ramq_push_valid[r] = 1'b1;
        push               = seq_ramq_push;
      end
      if (cover_ramq_push_valid && (cover_ramq_push.ram == l6_ram_t'(r))) begin
        ramq_push_valid[r] = 1'b1;
        push               = cover_ramq_push;
      end
      if (reloc_ramq_push_valid && (reloc_ramq_push.ram == l6_ram_t'(r))) begin
        ramq_push_valid[r] = 1'b1;
        push               = reloc_ramq_push;
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (store_ramq_push_valid[port] && (store_ramq_push[port].ram == l6_ram_t'(r))) begin
          ramq_push_valid[r] = 1'b1;
          push               = store_ramq_push[port];
        end
      end
    end

    assign ramq_push_data[r] = {push.write, push.addr, push.data};
  end

  chn_merge_ramq #(
      .REQ_T(l6_ram_req_t),
      .RAMS (L6_NUM_RAMS),
      .DEPTH(M6_QUEUE_DEPTH)
  ) u_ramq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ramq_push_valid(ramq_push_valid),
      .ramq_push_ready(ramq_push_ready),
      .ramq_push_data (ramq_push_data),
      .merge_ram_req  (merge_ram_req),
      .ram_merge_pop  (ram_merge_pop),
      .ramq_count     (ramq_count),
      .ramq_empty     (ramq_empty)
  );

  assign ramq_idle     = &ramq_empty;
  assign merge_fe_want = !ramq_idle;

endmodule
