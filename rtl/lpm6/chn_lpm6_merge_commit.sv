// =============================================================================
// chn_lpm6_merge_commit.sv : IPv6 merge commits, collapse check and frees
// =============================================================================

module chn_lpm6_merge_commit
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk state, the entry and the built node
    // verilator lint_off UNUSEDSIGNAL
    input m6_walk_t         seq_commit_walk,
    input l6_delta_route_t  seq_commit_entry,
    input m6_build_result_t build_seq_result,
    // verilator lint_on UNUSEDSIGNAL

    // Decisions and the child cover read, for the walk
    output logic       commit_seq_collapse,
    output logic       commit_seq_child_keep,
    output logic       commit_seq_child_done,
    output logic       commit_seq_child_read_valid,
    output m6_access_t commit_seq_child_read,
    output logic       commit_seq_reloc_pending,

    // Request queues and read data
    input logic        [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_commit_count,
    input l6_ram_rsp_t [L6_NUM_RAMS-1:0]                       ram_merge_rsp,

    // Store
    output logic                seq_store_start,
    output logic                seq_store_step,
    output m6_store_cmd_t       seq_store_cmd,
    output logic          [1:0] seq_store_free_push,
    output l6_free_req_t  [1:0] seq_store_free,
    input  logic                store_seq_done,
    input  l6_leaf_t            store_seq_pointer,
    input  code_word_t          store_seq_group_word,
    input  m6_reloc_t           store_seq_reloc,

    // Reserve return
    output logic      seq_reloc_start,
    output m6_reloc_t seq_reloc_rec,
    input  logic      reloc_seq_done,

    // Cover rewrite and intake
    output logic seq_cover_start,
    output logic seq_cover_drop,
    input  logic cover_seq_present,
    output logic seq_intake_present
);

  m6_walk_t                            walk;
  m6_seq_state_e                       state;
  m6_job_e                             job;
  // verilator lint_off UNUSEDSIGNAL
  l6_delta_route_t                     entry;
  // verilator lint_on UNUSEDSIGNAL
  m6_path_node_t   [M6_PATH_DEPTH-1:0] path;

  assign walk  = seq_commit_walk;
  assign state = walk.state;
  assign job   = walk.job;
  assign entry = seq_commit_entry;
  assign path  = walk.path;

  // Route found, covers run and reserve return of the step
  logic          present_q;
  logic          covers_run_q;
  logic          collapsed_q;
  m6_reloc_t     reloc_rec_q;
  logic          reloc_done_q;

  // Child read and the pending commit
  logic          collapse_check_q;
  logic          child_read_q;
  l6_leaf_t      child_leaf_q;
  l6_cover_t     child_cover_q;
  logic          commit_target_q;
  l6_leaf_t      commit_leaf_q;
  logic          commit_cover_q;
  m6_store_cmd_t store_cmd_q;

  // ===========================================================================
  // Commit words
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  m6_path_node_t commit_node;
  l6_pointer_t   child_pointer;
  // verilator lint_on UNUSEDSIGNAL
  l6_leaf_word_t commit_word;

  assign commit_node = path[commit_target_q?(walk.parent_index?2 : 1) : 1];

  // Parent of a stored node: the route node's parent, or that of a rebuilt parent
  // verilator lint_off UNUSEDSIGNAL
  m6_path_node_t reloc_parent;
  // verilator lint_on UNUSEDSIGNAL

  assign reloc_parent  = path[(job==JOB_PARENT)?(walk.parent_index?2 : 1) : 1];
  assign child_pointer = m6_leaf_pointer(child_leaf_q);

  always_comb begin
    commit_word                        = commit_node.leaf_word;
    commit_word[commit_node.leaf_lane] = commit_leaf_q;
  end

  // ===========================================================================
  // Child cover
  // ===========================================================================

  l6_ram_t                         child_cover_ram;
  logic                            child_ram_ready;
  logic                            child_rsp_valid;
  // verilator lint_off UNUSEDSIGNAL
  l6_cover_word_t                  child_rsp_word;
  l6_route_t                       default_rsp;
  // verilator lint_on UNUSEDSIGNAL

  // Registered like the node's RAM numbers; the child read waits a cycle for it
  logic           [L6_STAGE_W-1:0] child_stage_q;
  l6_ram_t                         child_cover_ram_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_stage_q     <= '0;
      child_cover_ram_q <= '0;
    end else begin
      child_stage_q     <= child_pointer.stage;
      child_cover_ram_q <= m6_ram_cover(child_pointer.stage);
    end
  end

  // The response and the queue count of the cover RAM are taken only once its
  // number belongs to the child, and the response only for the child read
  assign child_cover_ram = child_cover_ram_q;
  assign child_ram_ready = child_stage_q == child_pointer.stage;
  assign child_rsp_valid = child_read_q && child_ram_ready && ram_merge_rsp[child_cover_ram].valid;
  assign child_rsp_word  = l6_cover_word_t'(ram_merge_rsp[child_cover_ram].rdata[L6_COVER_W-1:0]);
  assign default_rsp     = l6_route_t'(ram_merge_rsp[L6_RAM_DEF].rdata[L6_ROUTE_W-1:0]);

  // Child cover once this entry's rule has applied to it, and whether it
  // shows the route
  l6_leaf_t  child_rsp_leaf;
  l6_leaf_t  child_rule_leaf;
  l6_leaf_t  child_after_leaf;
  // verilator lint_off UNUSEDSIGNAL
  l6_cover_t child_cover_after;
  // verilator lint_on UNUSEDSIGNAL
  logic      child_in_range;
  logic      child_present;

  assign child_rsp_leaf = m6_cover_leaf(m6_word_cover(child_rsp_word));
  assign child_rule_leaf = m6_mark_rule::apply(walk.rule_cfg, child_rsp_leaf);
  assign child_in_range = (job == JOB_ROUTE) && build_seq_result.pointer_in_range;
  assign child_present = child_in_range && m6_mark_rule::present(walk.rule_cfg, child_rsp_leaf);
  assign child_after_leaf = child_in_range ? child_rule_leaf : child_rsp_leaf;
  assign child_cover_after = m6_leaf_cover(child_after_leaf);

  // A node with one pointer and no route leaf still holds a route if its
  // child's cover is valid or names one, so that cover is read first
  assign commit_seq_collapse = entry.del && ((job == JOB_ROUTE) || (job == JOB_PARENT)) && !walk.node_group &&
                               !build_seq_result.routes && (build_seq_result.pointers == 2'd1);
  assign commit_seq_child_keep = collapse_check_q && child_rsp_valid && m6_mark_rule::holds(child_after_leaf);
  assign commit_seq_child_done = (!child_read_q && child_ram_ready) || child_rsp_valid;

  always_comb begin
    commit_seq_child_read       = '0;
    commit_seq_child_read.ram   = child_cover_ram;
    commit_seq_child_read.addr  = child_pointer.addr;
    commit_seq_child_read_valid = child_ram_ready && (ramq_commit_count[child_cover_ram] == '0);
  end

  // ===========================================================================
  // Store, cover rewrite and reserve return
  // ===========================================================================

  assign seq_store_start = (state == SEQ_STORE) || (state == SEQ_COMMIT);
  assign seq_store_step = state == SEQ_GROUP;
  assign seq_store_cmd = store_cmd_q;
  assign seq_cover_start = state == SEQ_COVERS;

  // The child of a collapsed node has its parent's cover by then, and the
  // collapse check applied the rule to its own, so the rewrite skips it
  assign seq_cover_drop = collapsed_q;

  // A step that placed a block in a reserve page returns the page before it ends
  assign commit_seq_reloc_pending = (reloc_rec_q.segment_lent || reloc_rec_q.chunk_lent) && !reloc_done_q;
  assign seq_reloc_start = state == SEQ_RELOC;
  assign seq_reloc_rec = reloc_rec_q;
  assign seq_intake_present = present_q || (covers_run_q && cover_seq_present);

  // Frees of a node that leaves the trie
  logic node_settled;
  logic node_leaves;
  logic replace_node;
  logic replace_group;

  always_comb begin
    seq_store_free_push = '0;
    seq_store_free = '0;
    seq_store_free[0] = '{
        vrf: entry.vrf,
        pool: walk.node_group ? l6_pool_t'(L6_POOL_LF1) : m6_pool_leaf(walk.node_stage),
        size_class: segment_class(walk.count),
        addr: walk.base
    };
    seq_store_free[1] = '{
        vrf: entry.vrf,
        pool: m6_pool_chunk(walk.node_stage),
        size_class: walk.node_dense ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE),
        addr: walk.node_addr
    };
    if (replace_group) begin
      seq_store_free_push = 2'b01;
    end else if (replace_node) begin
      seq_store_free_push = 2'b11;
    end
  end

  // A node under the collapse check is settled once its child's cover is
  // read. A route node that the rule left unchanged and that does not
  // collapse stays in the trie, and every other node leaves it.
  assign node_settled = ((state == SEQ_DECIDE) && !commit_seq_collapse) ||
                        ((state == SEQ_CHILD_WAIT) && collapse_check_q && commit_seq_child_done);
  assign node_leaves = node_settled && !walk.node_empty && (build_seq_result.changed || (job == JOB_PARENT) ||
                                                            ((state == SEQ_CHILD_WAIT) && !commit_seq_child_keep));

  assign replace_group = node_leaves && walk.node_group && (walk.base != '0);
  assign replace_node = node_leaves && !walk.node_group;

  // ===========================================================================
  // Commit sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q        <= 1'b0;
      covers_run_q     <= 1'b0;
      collapsed_q      <= 1'b0;
      reloc_rec_q      <= '0;
      reloc_done_q     <= 1'b0;
      collapse_check_q <= 1'b0;
      child_read_q     <= 1'b0;
      child_leaf_q     <= '0;
      child_cover_q    <= '0;
      commit_target_q  <= 1'b0;
      commit_leaf_q    <= '0;
      commit_cover_q   <= 1'b0;
      store_cmd_q      <= '0;
    end else begin
      case (state)

        SEQ_IDLE: begin
          present_q    <= 1'b0;
          covers_run_q <= 1'b0;
          collapsed_q  <= 1'b0;
          reloc_rec_q  <= '0;
          reloc_done_q <= 1'b0;
        end

        // Default route, written on a token
        SEQ_DEF_WAIT: begin
          if (ram_merge_rsp[L6_RAM_DEF].valid) begin
            present_q <= default_rsp.valid;
            store_cmd_q <= '0;
            store_cmd_q.kind <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            store_cmd_q.commit.ram <= l6_ram_t'(L6_RAM_DEF);
            store_cmd_q.commit.addr <= POOL_ADDR_W'(entry.vrf);
            store_cmd_q.commit.data         <= L6_RAM_DATA_W'(entry.del ? l6_route_t'('0) :
                                                             l6_route_t'({1'b1, L6_LEN_W'(0), entry.nh}));
          end
        end

        SEQ_GROUP: begin
          collapsed_q  <= 1'b0;
          reloc_rec_q  <= '0;
          reloc_done_q <= 1'b0;
        end

        // Store command of the built node
        SEQ_DECIDE: begin
          store_cmd_q <= '0;
          store_cmd_q.stage <= walk.node_stage;
          store_cmd_q.kind <= walk.node_group ? M6_STORE_GROUP : M6_STORE_CHUNK;
          store_cmd_q.cover_word <= walk.node_empty ? walk.new_cover : walk.node_cover;
          if (job == JOB_ROUTE) begin
            present_q <= present_q || build_seq_result.present;
          end
          if (commit_seq_collapse) begin
            collapse_check_q <= 1'b1;
            child_leaf_q     <= build_seq_result.pointer_leaf;
            child_cover_q    <= m6_word_cover(walk.node_cover);
            commit_target_q  <= job == JOB_PARENT;
          end
        end

        SEQ_STORE_WAIT: begin
          if (store_seq_done) begin
            // Blocks and referrer of the node, should its copy sit in a reserve page
            reloc_rec_q <= store_seq_reloc;
            if (walk.node_group) begin
              reloc_rec_q.ref_ram  <= l6_ram_t'(L6_RAM_G1);
              reloc_rec_q.ref_addr <= walk.group_addr;
            end else begin
              reloc_rec_q.ref_ram  <= m6_ram_leaf(reloc_parent.stage);
              reloc_rec_q.ref_addr <= reloc_parent.leaf_addr;
              reloc_rec_q.ref_lane <= reloc_parent.leaf_lane;
            end
            store_cmd_q              <= '0;
            store_cmd_q.kind         <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            commit_leaf_q            <= store_seq_pointer;
            commit_cover_q           <= 1'b0;
            if (walk.node_group) begin
              store_cmd_q.commit.ram  <= l6_ram_t'(L6_RAM_G1);
              store_cmd_q.commit.addr <= walk.group_addr;
              store_cmd_q.commit.data <= L6_RAM_DATA_W'(store_seq_group_word);
            end else if ((job != JOB_NEW) || ((walk.case_found != CASE_NEW) && (walk.case_found != CASE_BRANCH))) begin
              // Pointer rewritten in place, with the cover of a child that changes parent
              commit_target_q <= (job == JOB_PARENT);
              commit_cover_q  <= (job == JOB_NEW) || (job == JOB_BRANCH);
              if (job == JOB_BRANCH) begin
                child_cover_q <= '0;
              end else if ((m6_path_byte(
                      path[0].cover_word, walk.route_stage
                  ) >= walk.range_low) && (m6_path_byte(
                      path[0].cover_word, walk.route_stage
                  ) <= walk.range_high)) begin
                child_cover_q <= '{mark: '0, route: walk.cover_route};
              end else begin
                child_cover_q <= '0;
              end
              child_leaf_q <= path[1].leaf_word[path[1].leaf_lane];
            end
          end
        end

        // Cover word of the child that changes parent
        SEQ_CHILD_READ: begin
          if (commit_seq_child_read_valid) begin
            commit_leaf_q  <= child_leaf_q;
            commit_cover_q <= 1'b1;
            child_read_q   <= 1'b1;
          end
        end

        SEQ_CHILD_WAIT: begin
          if (collapse_check_q && child_rsp_valid && child_present) begin
            present_q <= 1'b1;
          end
          if (commit_seq_child_keep) begin
            // No collapse, the node is kept
            collapse_check_q <= 1'b0;
            child_read_q     <= 1'b0;
            commit_cover_q   <= 1'b0;
          end else if (commit_seq_child_done) begin
            collapse_check_q <= 1'b0;
            collapsed_q <= collapse_check_q;
            child_read_q <= 1'b0;
            store_cmd_q <= '0;
            store_cmd_q.kind <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            store_cmd_q.commit.ram <= m6_ram_leaf(commit_node.stage);
            store_cmd_q.commit.addr <= commit_node.leaf_addr;
            store_cmd_q.commit.data <= L6_RAM_DATA_W'(commit_word);
            store_cmd_q.commit_cover_valid <= commit_cover_q;
            store_cmd_q.commit_cover.write <= 1'b1;
            store_cmd_q.commit_cover.ram <= child_cover_ram;
            store_cmd_q.commit_cover.addr <= child_pointer.addr;
            store_cmd_q.commit_cover.data <= L6_RAM_DATA_W'({
              (child_read_q ? child_rsp_word.path : path[0].cover_word.path), child_cover_q
            });
          end
        end

        SEQ_COVERS: begin
          covers_run_q <= 1'b1;
        end

        SEQ_RELOC_WAIT: begin
          if (reloc_seq_done) begin
            reloc_done_q <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

endmodule
