// =============================================================================
// chn_lpm6_merge_chk.sv : IPv6 merge engine commit and queue assertions
// =============================================================================

module chn_lpm6_merge_chk
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
#(
    parameter int unsigned RAM_INDICES  = 10,
    parameter int unsigned POOL_INDICES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic delta_merge_valid,
    input logic merge_delta_take,
    input logic merge_delta_retire,
    input logic merge_regs_done,
    input logic busy,
    input logic long_held,
    input logic offer_long,
    input logic merge_delta_round_start,

    input logic                                               ramq_idle,
    input logic       [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_count,
    input logic                                               token_quiet,
    input logic                                               fe_merge_grant,
    input logic                                               merge_fe_want,
    input logic                                               commit_push,
    input logic       [            1:0]                       store_push_valid,
    input m6_access_t [            1:0]                       store_push,
    input logic                                               seq_push_valid,
    // Only the RAM number of these pushes is checked
    // verilator lint_off UNUSEDSIGNAL
    input m6_access_t                                         seq_push,
    input logic                                               cover_push_valid,
    input m6_access_t                                         cover_push,
    // verilator lint_on UNUSEDSIGNAL

    input logic                             merge_alloc_req_valid,
    input logic                             alloc_merge_req_ready,
    input l6_alloc_req_t                    merge_alloc_req,
    input logic                             merge_alloc_free_valid,
    input logic          [             1:0] store_free_push,
    input logic                             store_node_start,
    input logic                             store_lent,
    input logic          [L6_NUM_POOLS-1:0] alloc_merge_lent,
    input logic                             alloc_merge_free_ready,
    input l6_free_req_t                     merge_alloc_free,

    // Numbers that index the RAM response, queue count, hold and lent arrays
    input l6_ram_t  [ RAM_INDICES-1:0] ram_index,
    input l6_pool_t [POOL_INDICES-1:0] pool_index,

    // Commit command and the child whose cover it writes
    // verilator lint_off UNUSEDSIGNAL
    input m6_store_cmd_t commit_cmd,
    input l6_pointer_t   commit_child,
    // verilator lint_on UNUSEDSIGNAL

    // Walk, build and copy-back state, read only by the cover points
    input logic             [  L6_LEN_W-1:0] offer_len,
    input m6_seq_state_e                     seq_state,
    input m6_job_e                           seq_job,
    input m6_case_e                          seq_case,
    input logic                              seq_node_group,
    input logic             [L6_STAGE_W-1:0] seq_node_stage,
    input logic                              seq_node_dense,
    input logic                              seq_node_empty,
    input logic                              seq_node_segment,
    // verilator lint_off UNUSEDSIGNAL
    input m6_build_result_t                  build_result,
    // verilator lint_on UNUSEDSIGNAL
    input logic                              commit_collapse,
    input logic                              reloc_move_start,
    input logic                              reloc_move_chunk,

    // Route marks: the rule of the builder (0) and of the cover rewrite (1),
    // and the count pulse of the running entry
    // verilator lint_off UNUSEDSIGNAL
    input m6_build_cfg_t   [1:0] rule_cfg,
    input logic            [1:0] rule_valid,
    input l6_leaf_t        [1:0] rule_old_leaf,
    input l6_leaf_t        [1:0] rule_new_leaf,
    input l6_delta_route_t       entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  merge_regs_route_valid
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Commits
  // ===========================================================================

  // A commit leaves only once every earlier write has been performed, so one
  // token carries one commit and nothing queued before it
  a_commit_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> ramq_idle);

  // The cover of a node that changes parent goes with its commit, to a later
  // stage, while no token is in flight, so the next token performs both
  a_cover_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) store_push_valid[1] |-> commit_push && token_quiet);

  a_cover_after_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   store_push_valid[1] |-> store_push[1].write && (store_push[1].ram > store_push[0].ram));

  a_commit_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> store_push[0].write);

  // A child that changes parent takes its new cover in its own stage's cover RAM
  a_commit_cover_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_state == SEQ_COMMIT && commit_cmd.commit_cover_valid |->
                   commit_cmd.commit_cover.ram == l6_ram_cover(
      32'(commit_child.stage)
  ) && commit_cmd.commit_cover.addr == commit_child.addr);

  // ===========================================================================
  // Frees and retirement
  // ===========================================================================

  // A replaced block is freed only after the commit that unlinks it has been
  // performed
  a_free_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) merge_alloc_free_valid |-> ramq_idle);

  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_alloc_free_valid && !alloc_merge_free_ready |=> merge_alloc_free_valid && $stable(
      merge_alloc_free
  ));

  a_retire_after_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_retire |-> ramq_idle && busy);

  a_done_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n) merge_regs_done == merge_delta_retire);

  // The buffer offers no second long entry while one is held
  a_one_long_entry :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_take && long_held |-> !offer_long);

  // Every step of a long entry, its last included, starts a round
  a_round_per_step :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_round_start |-> long_held && busy);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_take |-> delta_merge_valid && !busy);

  // ===========================================================================
  // Frees of the node under build
  // ===========================================================================

  // Blocks of the node queued for their free (segment, chunk), and whether
  // the collapse check read its child. Both clear when the next node builds.
  m6_seq_state_e       state_before_q;
  logic          [1:0] node_freed_q;
  logic                child_checked_q;
  logic          [1:0] node_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before_q  <= SEQ_IDLE;
      node_freed_q    <= '0;
      child_checked_q <= 1'b0;
    end else begin
      state_before_q <= seq_state;
      if (seq_state == SEQ_BUILD) begin
        node_freed_q    <= '0;
        child_checked_q <= 1'b0;
      end else begin
        node_freed_q <= node_freed_q | store_free_push;
        if (seq_state == SEQ_CHILD_READ) begin
          child_checked_q <= 1'b1;
        end
      end
    end
  end

  // An all-empty group shares LF1 word 0 and has no segment of its own
  assign node_blocks = seq_node_group ? {1'b0, seq_node_segment} : 2'b11;

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) (store_free_push & node_freed_q) == '0);

  // A node rebuilt into new blocks, removed or collapsed has its own queued
  a_free_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_state == SEQ_STORE && !seq_node_empty |-> node_freed_q == node_blocks);

  a_free_removed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_state == SEQ_HEADER_READ && state_before_q == SEQ_DECIDE |-> node_freed_q == 2'b11);

  a_free_collapsed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_state == SEQ_COMMIT && state_before_q == SEQ_CHILD_WAIT && child_checked_q |->
      node_freed_q == 2'b11);

  // A route node that stays in the trie keeps its blocks
  a_kept_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_state == SEQ_COVERS && (state_before_q == SEQ_DECIDE || state_before_q == SEQ_CHILD_WAIT) |->
      node_freed_q == '0);

  // ===========================================================================
  // Reserve pages
  // ===========================================================================

  // Only the last node a step stores may sit in a reserve page, because only
  // its blocks are moved back
  a_one_lent_node :
  assert property (@(posedge clk) disable iff (!rst_n) store_node_start |-> !store_lent);

  // Every step ends with its borrowed reserve pages home
  a_reserve_home :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_delta_retire || (merge_delta_round_start && long_held) |-> alloc_merge_lent == '0);

  // ===========================================================================
  // Queues and tokens
  // ===========================================================================

  // The sources take turns on the queues and never push into a full one
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {seq_push_valid, cover_push_valid, store_push_valid[0]}
  ));

  a_seq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_push_valid |-> ramq_count[seq_push.ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));

  a_cover_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cover_push_valid |-> ramq_count[cover_push.ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   store_push_valid[0] |-> ramq_count[store_push[0].ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));

  // Every RAM and pool number that selects from an array lies inside it, in
  // every cycle, because the select is built whether or not it is used
  for (genvar index = 0; index < RAM_INDICES; index++) begin : g_ram_index
    a_ram_index_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ram_index[index] < l6_ram_t'(L6_NUM_RAMS));
  end

  for (genvar index = 0; index < POOL_INDICES; index++) begin : g_pool_index
    a_pool_index_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) pool_index[index] < l6_pool_t'(L6_NUM_POOLS));
  end

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) fe_merge_grant |-> merge_fe_want);

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_alloc_req_valid && !alloc_merge_req_ready |=> merge_alloc_req_valid && $stable(
      merge_alloc_req
  ));

  // ===========================================================================
  // Route marks
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL

  // A mark names only lengths tracked in its stage (six in a group, seven in a
  // chunk), never the leaf's own, and an empty leaf carries nothing but them
  function automatic logic mark_fits(input logic [L6_LEN_W-1:0] level_top, input l6_leaf_t leaf);
    l6_route_data_t data;
    logic           tracked;
    logic           own;
    data    = l6_route_data_t'(leaf.data);
    tracked = (level_top != L6_LEN_W'(16)) || !data.mark.enclosing[L6_MARK_LENS-1];
    own     = (data.mark.enclosing & m6_mark_bit(level_top, data.len)) != '0;
    case (leaf.kind)
      LEAF_ROUTE: return tracked && !own;
      LEAF_EMPTY: return tracked && !data.mark.provisional && (data.len == '0) && (data.nh == '0);
      default:    return 1'b1;
    endcase
  endfunction

  // A provisional route is kept from the old leaf, or is the fallback of a
  // delete at a tracked length
  function automatic logic provisional_fits(input m6_build_cfg_t cfg, input l6_leaf_t old_leaf,
                                            input l6_leaf_t new_leaf);
    l6_route_data_t old_data;
    l6_route_data_t new_data;
    l6_route_data_t fallback;
    logic           kept;
    logic           written;
    old_data = l6_route_data_t'(old_leaf.data);
    new_data = l6_route_data_t'(new_leaf.data);
    fallback = l6_route_data_t'(cfg.new_leaf.data);
    kept     = (old_leaf.kind == LEAF_ROUTE) && old_data.mark.provisional && (old_data.len == new_data.len) &&
               (old_data.nh == new_data.nh);
    written  = (cfg.op == BUILD_DELETE) && (cfg.new_leaf.kind == LEAF_ROUTE) && (fallback.len == new_data.len) &&
               (fallback.nh == new_data.nh) && (m6_mark_bit(cfg.level_top, new_data.len) != '0);
    return (new_leaf.kind != LEAF_ROUTE) || !new_data.mark.provisional || kept || written;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  for (genvar rule = 0; rule < 2; rule++) begin : g_rule
    a_rule_provisional :
    assert property (@(posedge clk) disable iff (!rst_n) rule_valid[rule] |-> provisional_fits(
        rule_cfg[rule], rule_old_leaf[rule], rule_new_leaf[rule]
    ));

    a_rule_mark :
    assert property (@(posedge clk) disable iff (!rst_n) rule_valid[rule] |-> mark_fits(
        rule_cfg[rule].level_top, rule_new_leaf[rule]
    ));
  end

  // A cover below the route node holds a route of the node's stage or none,
  // so the rewrite never reads the cover that a collapse has just moved
  // verilator lint_off UNUSEDSIGNAL
  l6_route_data_t cover_old_route;
  // verilator lint_on UNUSEDSIGNAL

  assign cover_old_route = l6_route_data_t'(rule_old_leaf[1].data);

  a_cover_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rule_valid[1] && (rule_old_leaf[1].kind == LEAF_ROUTE) |->
      m6_level_top(
      l6_stage_of_len(cover_old_route.len)
  ) == rule_cfg[1].level_top);

  // Route node of a short entry reached by the walk, and a new route node built
  logic short_entry;
  logic route_node_q;
  logic new_node_q;

  assign short_entry = (entry.len != '0) && !l6_long_entry(entry.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_node_q <= 1'b0;
      new_node_q   <= 1'b0;
    end else if (merge_delta_take) begin
      route_node_q <= 1'b0;
      new_node_q   <= 1'b0;
    end else if (seq_state == SEQ_DECIDE) begin
      route_node_q <= route_node_q || (seq_job == JOB_ROUTE);
      new_node_q   <= new_node_q || (seq_job == JOB_NEW);
    end
  end

  // A delete counts down only a route that its walk found a node for, and an
  // add that builds the route's node anew always counts up
  a_delete_count_node :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_delta_retire && short_entry && entry.del && merge_regs_route_valid |-> route_node_q);

  a_new_node_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_delta_retire && short_entry && !entry.del && new_node_q |-> merge_regs_route_valid);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  localparam logic [L6_STAGE_W-1:0] LAST_STAGE = L6_STAGE_W'(15);

  logic node_built;
  logic node_chunk;
  logic new_dense;

  assign node_built = seq_state == SEQ_DECIDE;
  assign node_chunk = !seq_node_group && !seq_node_empty;
  assign new_dense  = build_result.count > POS_COUNT_W'(SPARSE_HEADS);

  // Cases of the walk, each at its commit
  c_case_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) commit_push && seq_case == CASE_REBUILD && seq_job == JOB_ROUTE);

  c_case_new :
  cover property (@(posedge clk) disable iff (!rst_n) commit_push && seq_case == CASE_NEW);

  c_case_above :
  cover property (@(posedge clk) disable iff (!rst_n) commit_push && seq_case == CASE_ABOVE);

  c_case_branch :
  cover property (@(posedge clk) disable iff (!rst_n) commit_push && seq_case == CASE_BRANCH);

  c_parent_second_pointer :
  cover property (@(posedge clk) disable iff (!rst_n)
                  node_built && seq_job == JOB_PARENT && seq_case == CASE_NEW && build_result.pointers == 2'd2);

  // Deletes that leave a node without a route
  c_node_removed :
  cover property (@(posedge clk) disable iff (!rst_n)
                  node_built && !commit_collapse && seq_job == JOB_ROUTE && build_result.changed && !seq_node_group &&
      !build_result.occupied);

  c_node_collapsed :
  cover property (@(posedge clk) disable iff (!rst_n) node_built && commit_collapse && seq_job == JOB_ROUTE);

  c_parent_collapsed :
  cover property (@(posedge clk) disable iff (!rst_n) node_built && commit_collapse && seq_job == JOB_PARENT);

  // Covers, on a change of parent and below the route
  c_cover_new_parent :
  cover property (@(posedge clk) disable iff (!rst_n) store_push_valid[1]);

  c_cover_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) cover_push_valid && cover_push.write);

  // Chunk rewrites between the sparse and dense forms
  c_sparse_to_dense_last :
  cover property (@(posedge clk) disable iff (!rst_n)
                  node_built && build_result.changed && node_chunk && seq_node_stage == LAST_STAGE && !seq_node_dense &&
      new_dense);

  c_dense_to_sparse :
  cover property (@(posedge clk) disable iff (!rst_n)
                  node_built && build_result.changed && node_chunk && seq_node_dense && !new_dense);

  // Entries and group steps
  c_take_default :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && offer_len == '0);

  c_take_long :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && offer_long);

  c_step_round :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_round_start && long_held);

  c_take_in_round :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && long_held);

  // Merge reserve and copy-back
  c_reserve_lent :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_merge_lent != '0);

  c_copy_back_segment :
  cover property (@(posedge clk) disable iff (!rst_n) reloc_move_start && !reloc_move_chunk);

  c_copy_back_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) reloc_move_start && reloc_move_chunk);

  // No disable condition, because the cover watches the reset itself
  c_reset_mid_merge :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(busy));

  /* verilator lint_on SYNCASYNCNET */

endmodule
