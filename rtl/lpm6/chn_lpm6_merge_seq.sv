// =============================================================================
// chn_lpm6_merge_seq.sv : merge walk, case decision and sequencing
// =============================================================================

module chn_lpm6_merge_seq
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running entry, registered by the intake
    input  logic                             intake_seq_start,
    input  l6_delta_route_t                  intake_seq_entry,
    input  logic            [G1_INDEX_W-1:0] intake_seq_group,
    output logic                             seq_intake_done,

    // Request queues and read data
    output logic                                                seq_ramq_push_valid,
    output m6_access_t                                          seq_ramq_push,
    input  logic        [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_seq_count,
    input  l6_ram_rsp_t [L6_NUM_RAMS-1:0]                       ram_merge_rsp,
    input  logic                                                ramq_seq_idle,

    // Builder
    output logic                                   seq_build_load_valid,
    output logic             [     BUF_ADDR_W-1:0] seq_build_load_addr,
    output logic             [ M6_LEAF_WORD_W-1:0] seq_build_load_data,
    output logic                                   seq_build_start,
    output m6_build_cfg_t                          seq_build_cfg,
    output logic             [CHUNK_POSITIONS-1:0] seq_build_heads_old,
    input  logic                                   build_seq_done,
    // verilator lint_off UNUSEDSIGNAL
    input  m6_build_result_t                       build_seq_result,
    // verilator lint_on UNUSEDSIGNAL

    // Walk state and the node being built, for the commit side
    output m6_walk_t seq_commit_walk,

    // Decisions and the child cover read of the commit side
    input logic       commit_seq_collapse,
    input logic       commit_seq_child_keep,
    input logic       commit_seq_child_done,
    input logic       commit_seq_child_read_valid,
    input m6_access_t commit_seq_child_read,
    input logic       commit_seq_reloc_pending,

    // Store, reserve return and cover rewrite
    input  logic          store_seq_done,
    input  l6_leaf_t      store_seq_pointer,
    input  logic          reloc_seq_done,
    output m6_build_cfg_t seq_cover_cfg,
    input  logic          cover_seq_busy
);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  m6_seq_state_e                                          state_q;
  m6_job_e                                                job_q;
  m6_case_e                                               case_q;
  logic                                                   walk_q;
  logic                                                   after_covers_q;
  logic                                                   parent_index_q;

  // Entry and long-entry groups
  l6_delta_route_t                                        entry;
  logic            [     L6_STAGE_W-1:0]                  route_stage;
  m6_build_cfg_t                                          cfg_route;
  m6_build_cfg_t                                          cfg_new;
  l6_route_t                                              entry_cover_route;
  logic            [         HEAD_W-1:0]                  range_low;
  logic            [         HEAD_W-1:0]                  range_high;
  logic            [     G1_INDEX_W-1:0]                  group_q;

  // Walk path, node 0 the deepest
  m6_path_node_t   [  M6_PATH_DEPTH-1:0]                  path_q;

  // Node being loaded and built
  logic            [     L6_STAGE_W-1:0]                  node_stage_q;
  logic            [    POOL_ADDR_W-1:0]                  node_addr_q;
  logic                                                   node_dense_q;
  logic                                                   node_empty_q;
  l6_cover_word_t                                         node_cover_q;
  logic            [    DENSE_WORDS-1:0][NODE_WORD_W-1:0] header_q;
  logic            [CHUNK_POSITIONS-1:0]                  heads_q;
  logic            [    POS_COUNT_W-1:0]                  count_q;
  logic            [    POOL_ADDR_W-1:0]                  base_q;
  m6_build_cfg_t                                          cfg_q;
  l6_cover_word_t                                         new_cover_q;

  // Read counters
  logic            [    POS_COUNT_W-1:0]                  push_count_q;
  logic            [    POS_COUNT_W-1:0]                  rsp_count_q;
  logic                                                   cover_sent_q;
  logic                                                   cover_got_q;

  // Stage where a branch node parts
  logic            [     L6_STAGE_W-1:0]                  branch_stage_q;


  assign entry = intake_seq_entry;

  chn_lpm6_merge_entry u_entry (
      .entry            (entry),
      .entry_stage      (route_stage),
      .entry_cover_route(entry_cover_route),
      .entry_range_low  (range_low),
      .entry_range_high (range_high),
      .entry_cfg_route  (cfg_route),
      .entry_cfg_new    (cfg_new)
  );

  assign seq_cover_cfg = cfg_route;

  // ===========================================================================
  // Node geometry and decode
  // ===========================================================================

  logic                          node_group;
  l6_ram_t                       header_ram;
  l6_ram_t                       cover_ram;
  l6_ram_t                       leaf_ram;
  logic                          rams_ready;
  logic    [                2:0] header_words;
  logic    [    POS_COUNT_W-1:0] old_words;
  logic    [         HEAD_W-1:0] node_position;
  logic    [CHUNK_POSITIONS-1:0] decoded_heads;
  logic    [    POS_COUNT_W-1:0] decoded_count;
  logic    [    POOL_ADDR_W-1:0] decoded_base;
  // The decode's own path outputs are replaced by the two-cycle pick below
  // verilator lint_off UNUSEDSIGNAL
  logic    [    POOL_ADDR_W-1:0] path_addr;
  logic    [                1:0] path_lane;
  // verilator lint_on UNUSEDSIGNAL
  logic    [    POOL_ADDR_W-1:0] group_addr;
  logic                          header_issue;
  logic                          cover_issue;
  logic                          path_differs;
  logic    [     L6_STAGE_W-1:0] differ_byte;

  assign node_group = node_stage_q == L6_STAGE_W'(1);

  chn_lpm6_merge_node u_node (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_node_stage        (node_stage_q),
      .seq_node_cover        (node_cover_q),
      .seq_node_prefix       (entry.prefix),
      .seq_node_route_stage  (route_stage),
      .seq_node_state        (state_q),
      .seq_node_dense        (node_dense_q),
      .seq_node_addr         (node_addr_q),
      .seq_node_group_addr   (group_addr),
      .seq_node_base         (base_q),
      .seq_node_leaf_addr    (path_q[0].leaf_addr),
      .seq_node_vrf          (entry.vrf),
      .seq_node_push_count   (push_count_q),
      .seq_node_cover_sent   (cover_sent_q),
      .seq_node_old_words    (old_words),
      .commit_node_read_valid(commit_seq_child_read_valid),
      .commit_node_read      (commit_seq_child_read),
      .ramq_node_count       (ramq_seq_count),
      .node_ramq_push_valid  (seq_ramq_push_valid),
      .node_ramq_push        (seq_ramq_push),
      .node_seq_header_issue (header_issue),
      .node_seq_cover_issue  (cover_issue),
      .node_seq_header_ram   (header_ram),
      .node_seq_cover_ram    (cover_ram),
      .node_seq_leaf_ram     (leaf_ram),
      .node_seq_rams_ready   (rams_ready),
      .node_seq_position     (node_position),
      .node_seq_path_differs (path_differs),
      .node_seq_differ_byte  (differ_byte)
  );

  assign header_words = (!node_group && node_dense_q) ? 3'd4 : 3'd1;
  assign old_words    = segment_words(count_q);
  assign group_addr    = POOL_ADDR_W'({entry.vrf, group_q});

  chn_merge_decode u_decode (
      .header_word  (header_q),
      .header_group (node_group),
      .header_dense (node_dense_q),
      .decoded_heads(decoded_heads),
      .decoded_count(decoded_count),
      .decoded_base (decoded_base),
      .path_position(node_position),
      .path_addr    (path_addr),
      .path_lane    (path_lane)
  );

  // Leaf of the path position, found as a lookup does, in two cycles: the
  // codeword and its offset are taken while the node decodes, the count and
  // the index add follow
  code_word_t                     path_code;
  // verilator lint_off UNUSEDSIGNAL
  sparse_word_t                   path_sparse;
  // verilator lint_on UNUSEDSIGNAL
  logic         [ CODEWORD_W-1:0] pick_bits;
  logic         [   HEAD_W/2-1:0] pick_heads;
  logic         [            4:0] pick_ones;
  logic         [            4:0] pick_ones_q;
  logic         [   OFFSET_W-1:0] pick_offset_q;
  logic         [POOL_ADDR_W-1:0] pick_base_q;
  logic                           pick_sparse_q;
  logic         [   HEAD_W/2-1:0] pick_heads_q;
  logic         [POOL_ADDR_W+1:0] leaf_index;

  assign path_code   = code_word_t'(header_q[node_group?2'd0 : node_position[7:6]]);
  assign path_sparse = sparse_word_t'(header_q[0]);
  assign pick_bits   = path_code.codeword[node_position[5:4]] & ({CODEWORD_W{1'b1}} >> (4'd15 - node_position[3:0]));

  always_comb begin
    pick_heads = '0;
    for (int unsigned k = 1; k < SPARSE_HEADS; k++) begin
      if ((4'(k) < path_sparse.count) && (path_sparse.head[k] <= node_position)) begin
        pick_heads = pick_heads + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_ones_q   <= '0;
      pick_offset_q <= '0;
      pick_base_q   <= '0;
      pick_sparse_q <= 1'b0;
      pick_heads_q  <= '0;
    end else if (state_q == SEQ_DECODE) begin
      pick_ones_q   <= pick_ones;
      pick_offset_q <= path_code.offset[node_position[5:4]];
      pick_base_q   <= (node_group || node_dense_q) ? path_code.base : path_sparse.base;
      pick_sparse_q <= !node_group && !node_dense_q;
      pick_heads_q  <= pick_heads;
    end
  end

  always_comb begin
    pick_ones = '0;
    for (int unsigned b = 0; b < CODEWORD_W; b++) begin
      pick_ones = pick_ones + 5'(pick_bits[b]);
    end
  end

  always_comb begin
    if (pick_sparse_q) begin
      leaf_index = {pick_base_q, 2'b00} + (POOL_ADDR_W + 2)'(pick_heads_q);
    end else begin
      leaf_index = {pick_base_q, 2'b00} + (POOL_ADDR_W + 2)'(pick_offset_q) + (POOL_ADDR_W + 2)'(pick_ones_q) -
                   (POOL_ADDR_W + 2)'(1);
    end
  end

  // Leaf on the walk
  logic        leaf_rsp_valid;
  l6_leaf_t    step_leaf;
  // verilator lint_off UNUSEDSIGNAL
  l6_pointer_t step_pointer;
  // verilator lint_on UNUSEDSIGNAL

  assign step_leaf = path_q[0].leaf_word[path_q[0].leaf_lane];
  assign step_pointer = m6_leaf_pointer(step_leaf);
  assign leaf_rsp_valid = rams_ready && ram_merge_rsp[leaf_ram].valid;

  // Covers that move with a node: the cover of the node read last, the cover
  // of the deepest node on the walk, and the path of a new route node
  l6_cover_t                 node_cover;
  l6_cover_t                 path_cover;
  logic      [L6_PATH_W-1:0] route_path;

  assign node_cover = m6_word_cover(node_cover_q);
  assign path_cover = m6_word_cover(path_q[0].cover_word);
  assign route_path = m6_path(entry.prefix, route_stage);

  assign seq_build_load_valid = (state_q == SEQ_SEGMENT) && (rsp_count_q != push_count_q) && leaf_rsp_valid;
  assign seq_build_load_addr = BUF_ADDR_W'(rsp_count_q);
  assign seq_build_load_data = ram_merge_rsp[leaf_ram].rdata[M6_LEAF_WORD_W-1:0];
  assign seq_build_start = state_q == SEQ_BUILD;
  assign seq_build_cfg = cfg_q;
  assign seq_build_heads_old = heads_q;

  // ===========================================================================
  // Commit side
  // ===========================================================================

  always_comb begin
    seq_commit_walk.state        = state_q;
    seq_commit_walk.job          = job_q;
    seq_commit_walk.case_found   = case_q;
    seq_commit_walk.parent_index = parent_index_q;
    seq_commit_walk.route_stage  = route_stage;
    seq_commit_walk.cover_route  = entry_cover_route;
    seq_commit_walk.rule_cfg     = cfg_route;
    seq_commit_walk.range_low    = range_low;
    seq_commit_walk.range_high   = range_high;
    seq_commit_walk.path         = path_q;
    seq_commit_walk.node_group   = node_group;
    seq_commit_walk.node_stage   = node_stage_q;
    seq_commit_walk.node_addr    = node_addr_q;
    seq_commit_walk.node_dense   = node_dense_q;
    seq_commit_walk.node_empty   = node_empty_q;
    seq_commit_walk.node_cover   = node_cover_q;
    seq_commit_walk.new_cover    = new_cover_q;
    seq_commit_walk.count        = count_q;
    seq_commit_walk.base         = base_q;
    seq_commit_walk.group_addr   = group_addr;
  end

  assign seq_intake_done = (state_q == SEQ_FINISH) && ramq_seq_idle && !cover_seq_busy && !commit_seq_reloc_pending;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic read_rsp_header;
  logic read_rsp_cover;

  // Responses count only for reads of this node, once its RAM numbers are in
  assign read_rsp_header = rams_ready && (rsp_count_q != push_count_q) && ram_merge_rsp[header_ram].valid &&
                           (state_q == SEQ_HEADER_WAIT || state_q == SEQ_HEADER_READ);
  assign read_rsp_cover = !node_group && rams_ready && cover_sent_q && !cover_got_q && ram_merge_rsp[cover_ram].valid &&
                          (state_q == SEQ_HEADER_WAIT || state_q == SEQ_HEADER_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      job_q          <= JOB_ROUTE;
      case_q         <= CASE_REBUILD;
      walk_q         <= 1'b0;
      after_covers_q <= 1'b0;
      parent_index_q <= 1'b0;
      group_q        <= '0;
      path_q         <= '0;
      node_stage_q   <= L6_STAGE_W'(1);
      node_addr_q    <= '0;
      node_dense_q   <= 1'b0;
      node_empty_q   <= 1'b0;
      node_cover_q   <= '0;
      header_q       <= '0;
      heads_q        <= '0;
      count_q        <= '0;
      base_q         <= '0;
      cfg_q          <= '0;
      new_cover_q    <= '0;
      push_count_q   <= '0;
      rsp_count_q    <= '0;
      cover_sent_q   <= 1'b0;
      cover_got_q    <= 1'b0;
      branch_stage_q <= '0;
    end else begin
      case (state_q)

        // Take
        SEQ_IDLE: begin
          if (intake_seq_start) begin
            group_q <= intake_seq_group;
            state_q <= (entry.len == '0) ? SEQ_DEF_READ : SEQ_GROUP;
          end
        end

        // Default route, read for the route count and then written on a token
        SEQ_DEF_READ: begin
          if (seq_ramq_push_valid) begin
            state_q <= SEQ_DEF_WAIT;
          end
        end

        SEQ_DEF_WAIT: begin
          if (ram_merge_rsp[L6_RAM_DEF].valid) begin
            after_covers_q <= 1'b0;
            state_q <= SEQ_COMMIT;
          end
        end

        // Walk from the group along the prefix
        SEQ_GROUP: begin
          node_stage_q    <= L6_STAGE_W'(1);
          node_addr_q     <= group_addr;
          node_dense_q    <= 1'b0;
          node_empty_q    <= 1'b0;
          node_cover_q    <= '0;
          path_q          <= '0;
          path_q[0].stage <= L6_STAGE_W'(1);
          path_q[0].addr  <= group_addr;
          walk_q          <= 1'b1;
          after_covers_q  <= 1'b0;
          push_count_q    <= '0;
          rsp_count_q     <= '0;
          cover_sent_q    <= 1'b0;
          cover_got_q     <= 1'b0;
          state_q         <= SEQ_HEADER_READ;
        end

        SEQ_HEADER_READ, SEQ_HEADER_WAIT: begin
          if (header_issue) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (cover_issue) begin
            cover_sent_q <= 1'b1;
          end
          if ((push_count_q == POS_COUNT_W'(header_words)) && (node_group || cover_sent_q)) begin
            state_q <= SEQ_HEADER_WAIT;
          end
          if (read_rsp_header) begin
            header_q[rsp_count_q[1:0]] <= ram_merge_rsp[header_ram].rdata[NODE_WORD_W-1:0];
            rsp_count_q                <= rsp_count_q + 1'b1;
          end
          if (read_rsp_cover) begin
            node_cover_q <= l6_cover_word_t'(ram_merge_rsp[cover_ram].rdata[L6_COVER_W-1:0]);
            if (walk_q) begin
              path_q[0].cover_word <= l6_cover_word_t'(ram_merge_rsp[cover_ram].rdata[L6_COVER_W-1:0]);
            end
            cover_got_q <= 1'b1;
          end
          if ((state_q == SEQ_HEADER_WAIT) && (rsp_count_q == POS_COUNT_W'(header_words)) &&
              (node_group || cover_got_q)) begin
            state_q <= SEQ_DECODE;
          end
        end

        SEQ_DECODE: begin
          heads_q      <= decoded_heads;
          count_q      <= decoded_count;
          base_q       <= decoded_base;
          push_count_q <= '0;
          rsp_count_q  <= '0;
          if (!walk_q) begin
            state_q <= SEQ_SEGMENT;
          end else if (!node_group && (path_differs || (node_stage_q > route_stage))) begin
            // The prefix leaves the path above this node, or the node lies deeper
            if (entry.del) begin
              state_q <= SEQ_FINISH;
            end else begin
              case_q         <= path_differs ? CASE_BRANCH : CASE_ABOVE;
              branch_stage_q <= differ_byte;
              job_q          <= JOB_NEW;
              cfg_q          <= cfg_new;
              if (!path_differs) begin
                cfg_q.set_valid       <= 2'b01;
                cfg_q.set_position[0] <= m6_path_byte(node_cover_q, route_stage);
                cfg_q.set_leaf[0]     <= path_q[1].leaf_word[path_q[1].leaf_lane];
              end
              new_cover_q  <= m6_cover_word(route_path, path_differs ? '0 : node_cover);
              node_stage_q <= route_stage;
              node_empty_q <= 1'b1;
              state_q      <= SEQ_BUILD;
            end
          end else if (node_stage_q == route_stage) begin
            job_q   <= JOB_ROUTE;
            case_q  <= CASE_REBUILD;
            cfg_q   <= cfg_route;
            state_q <= SEQ_SEGMENT;
          end else begin
            state_q <= SEQ_LEAF_ADDR;
          end
        end

        SEQ_LEAF_ADDR: begin
          path_q[0].leaf_addr <= leaf_index[POOL_ADDR_W+1:2];
          path_q[0].leaf_lane <= leaf_index[1:0];
          state_q             <= SEQ_LEAF_READ;
        end

        SEQ_LEAF_READ: begin
          if (seq_ramq_push_valid) begin
            state_q <= SEQ_LEAF_WAIT;
          end
        end

        SEQ_LEAF_WAIT: begin
          if (leaf_rsp_valid) begin
            path_q[0].leaf_word <= l6_leaf_word_t'(ram_merge_rsp[leaf_ram].rdata[M6_LEAF_WORD_W-1:0]);
            state_q             <= SEQ_STEP;
          end
        end

        SEQ_STEP: begin
          if (step_leaf.kind[1]) begin
            // Descend through the pointer
            path_q[M6_PATH_DEPTH-1:1] <= path_q[M6_PATH_DEPTH-2:0];
            path_q[0]                 <= '0;
            path_q[0].stage           <= step_pointer.stage;
            path_q[0].addr            <= step_pointer.addr;
            path_q[0].dense           <= step_leaf.kind == LEAF_DENSE_PTR;
            node_stage_q              <= step_pointer.stage;
            node_addr_q               <= step_pointer.addr;
            node_dense_q              <= step_leaf.kind == LEAF_DENSE_PTR;
            push_count_q              <= '0;
            rsp_count_q               <= '0;
            cover_sent_q              <= 1'b0;
            cover_got_q               <= 1'b0;
            state_q                   <= SEQ_HEADER_READ;
          end else if (entry.del) begin
            state_q <= SEQ_FINISH;
          end else begin
            // New route node below a route or empty leaf
            case_q       <= CASE_NEW;
            job_q        <= JOB_NEW;
            cfg_q        <= cfg_new;
            new_cover_q  <= m6_cover_word(route_path, m6_leaf_cover(step_leaf));
            node_stage_q <= route_stage;
            node_empty_q <= 1'b1;
            state_q      <= SEQ_BUILD;
          end
        end

        // Old leaf segment into the builder
        SEQ_SEGMENT: begin
          if (seq_ramq_push_valid) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (seq_build_load_valid) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if ((rsp_count_q + POS_COUNT_W'(seq_build_load_valid)) == old_words) begin
            state_q <= SEQ_BUILD;
          end
        end

        SEQ_BUILD: begin
          if (node_empty_q) begin
            heads_q <= CHUNK_POSITIONS'(1);
          end
          state_q <= SEQ_BUILD_WAIT;
        end

        SEQ_BUILD_WAIT: begin
          if (build_seq_done) begin
            state_q <= SEQ_DECIDE;
          end
        end

        // What the built node leads to
        SEQ_DECIDE: begin
          if (job_q == JOB_ROUTE) begin
            after_covers_q <= 1'b1;
          end
          if (commit_seq_collapse) begin
            state_q <= SEQ_CHILD_READ;
          end else if ((job_q == JOB_ROUTE) && !build_seq_result.changed) begin
            state_q <= SEQ_COVERS;
          end else if ((job_q == JOB_ROUTE) && !node_group && !build_seq_result.occupied) begin
            // Removal, the parent position takes the cover
            job_q                 <= JOB_PARENT;
            parent_index_q        <= 1'b1;
            walk_q                <= 1'b0;
            after_covers_q        <= 1'b0;
            cfg_q                 <= m6_cfg_node(path_q[1].stage);
            cfg_q.set_valid       <= 2'b01;
            cfg_q.set_position[0] <= m6_position(entry.prefix, path_q[1].stage);
            cfg_q.set_leaf[0]     <= m6_cover_leaf(node_cover);
            node_stage_q          <= path_q[1].stage;
            node_addr_q           <= path_q[1].addr;
            node_dense_q          <= path_q[1].dense;
            node_empty_q          <= 1'b0;
            push_count_q          <= '0;
            rsp_count_q           <= '0;
            cover_sent_q          <= 1'b0;
            cover_got_q           <= 1'b0;
            state_q               <= SEQ_HEADER_READ;
          end else begin
            state_q <= SEQ_STORE;
          end
        end

        SEQ_STORE: begin
          state_q <= SEQ_STORE_WAIT;
        end

        SEQ_STORE_WAIT: begin
          if (store_seq_done) begin
            if (node_group) begin
              state_q <= SEQ_COMMIT;
            end else if ((job_q == JOB_NEW) && (case_q == CASE_NEW)) begin
              // Parent rebuilt with a pointer at the prefix position
              job_q                 <= JOB_PARENT;
              parent_index_q        <= 1'b0;
              walk_q                <= 1'b0;
              cfg_q                 <= m6_cfg_node(path_q[0].stage);
              cfg_q.set_valid       <= 2'b01;
              cfg_q.set_position[0] <= m6_position(entry.prefix, path_q[0].stage);
              cfg_q.set_leaf[0]     <= store_seq_pointer;
              node_stage_q          <= path_q[0].stage;
              node_addr_q           <= path_q[0].addr;
              node_dense_q          <= path_q[0].dense;
              node_empty_q          <= 1'b0;
              push_count_q          <= '0;
              rsp_count_q           <= '0;
              cover_sent_q          <= 1'b0;
              cover_got_q           <= 1'b0;
              state_q               <= SEQ_HEADER_READ;
            end else if ((job_q == JOB_NEW) && (case_q == CASE_BRANCH)) begin
              // Branch node where the paths part, over the child and the new node
              job_q                 <= JOB_BRANCH;
              cfg_q                 <= m6_cfg_node(branch_stage_q);
              cfg_q.empty_node      <= 1'b1;
              cfg_q.set_valid       <= 2'b11;
              cfg_q.set_position[0] <= m6_path_byte(path_q[0].cover_word, branch_stage_q);
              cfg_q.set_leaf[0]     <= path_q[1].leaf_word[path_q[1].leaf_lane];
              cfg_q.set_position[1] <= m6_position(entry.prefix, branch_stage_q);
              cfg_q.set_leaf[1]     <= store_seq_pointer;
              new_cover_q           <= m6_cover_word(m6_path(entry.prefix, branch_stage_q), path_cover);
              node_stage_q          <= branch_stage_q;
              node_empty_q          <= 1'b1;
              state_q               <= SEQ_BUILD;
            end else begin
              // Pointer rewritten in place
              state_q <= SEQ_CHILD_WAIT;
            end
          end
        end

        // Cover word of the child that changes parent
        SEQ_CHILD_READ: begin
          if (seq_ramq_push_valid) begin
            state_q <= SEQ_CHILD_WAIT;
          end
        end

        SEQ_CHILD_WAIT: begin
          if (commit_seq_child_keep) begin
            // No collapse, the node is kept
            state_q <= ((job_q == JOB_PARENT) || build_seq_result.changed) ? SEQ_STORE : SEQ_COVERS;
          end else if (commit_seq_child_done) begin
            state_q <= SEQ_COMMIT;
          end
        end

        SEQ_COMMIT: begin
          state_q <= SEQ_COMMIT_WAIT;
        end

        SEQ_COMMIT_WAIT: begin
          if (store_seq_done) begin
            state_q <= after_covers_q ? SEQ_COVERS : SEQ_FINISH;
          end
        end

        // Covers of the nodes below the route's positions
        SEQ_COVERS: begin
          state_q <= SEQ_COVERS_WAIT;
        end

        SEQ_COVERS_WAIT: begin
          if (!cover_seq_busy) begin
            state_q <= SEQ_FINISH;
          end
        end

        SEQ_FINISH: begin
          if (seq_intake_done) begin
            state_q <= SEQ_IDLE;
          end else if (commit_seq_reloc_pending && ramq_seq_idle && !cover_seq_busy) begin
            state_q <= SEQ_RELOC;
          end
        end

        SEQ_RELOC: begin
          state_q <= SEQ_RELOC_WAIT;
        end

        SEQ_RELOC_WAIT: begin
          if (reloc_seq_done) begin
            state_q <= SEQ_FINISH;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase

    end
  end

endmodule
