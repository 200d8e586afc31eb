// =============================================================================
// chn_merge_seq.sv : merge walk, rebuild and commit sequencer
// =============================================================================

module chn_merge_seq
  import chn_pkg::*;
  import chn_merge_pkg::*;
  import chn_merge_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Delta buffer and step bookkeeping
    input  delta_route_t delta_merge_route,
    output seq_event_t   seq_step_event,
    output node_ref_t    seq_step_node,
    input  step_ctl_t    step_seq_ctl,

    // Request queues and read responses
    output logic     [NUM_RAMS-1:0]                    seq_ramq_push_valid,
    output ram_req_t [NUM_RAMS-1:0]                    seq_ramq_push_req,
    input  logic     [NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_seq_count,
    input  ram_rsp_t [NUM_RAMS-1:0]                    ram_merge_rsp,
    input  logic                                       ramq_seq_barrier,
    input  logic                                       ramq_seq_idle,
    output logic                                       seq_commit_push,

    // Allocator
    output logic                        merge_alloc_req_valid,
    input  logic                        alloc_merge_req_ready,
    input  logic                        alloc_merge_rsp_valid,
    input  logic      [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                        alloc_merge_quiet,
    output logic                        merge_alloc_free_valid,
    input  logic                        alloc_merge_free_ready,
    output free_req_t                   merge_alloc_free,

    // Reserve return
    output logic seq_reloc_start,
    input  logic reloc_seq_done,

    // Builder
    output logic                                                 seq_build_load_valid,
    output logic          [     BUF_ADDR_W-1:0]                  seq_build_load_addr,
    output logic          [    LEAF_WORD_W-1:0]                  seq_build_load_data,
    output logic                                                 seq_build_start,
    output build_cfg_t                                           seq_build_cfg,
    output logic          [CHUNK_POSITIONS-1:0]                  seq_build_heads_old,
    input  logic                                                 build_seq_done,
    input  build_result_t                                        build_seq_result,
    input  logic          [CHUNK_POSITIONS-1:0]                  build_seq_heads_new,
    input  logic          [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_seq_count_before,
    input  logic          [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_seq_sparse_head,
    output logic                                                 seq_build_read_valid,
    output logic          [     BUF_ADDR_W-1:0]                  seq_build_read_addr,
    input  logic                                                 build_seq_read_valid,
    input  logic          [    LEAF_WORD_W-1:0]                  build_seq_read_data,

    // Cover engine
    output logic               seq_cover_delete,
    output logic   [LEN_W-1:0] seq_cover_len,
    output logic   [ NH_W-1:0] seq_cover_nh,
    output route_t             seq_cover_fallback,
    output ram_e               seq_cover_ram,
    input  logic               cover_seq_room,

    output logic seq_busy
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_GROUP_START,
    ST_LOAD_HEADER,
    ST_LOAD_DECODE,
    ST_LOAD_SEGMENT,
    ST_WALK_READ,
    ST_BUILD,
    ST_BUILD_WAIT,
    ST_DECIDE,
    ST_STORE,
    ST_PARENT,
    ST_DONE,
    ST_QUIET,
    ST_RELOC,
    ST_RELOC_WAIT
  } state_e;

  state_e                                              state_q;

  // Node being loaded or built
  logic         [                1:0]                  node_level_q;
  logic                                                node_empty_q;
  logic         [    POOL_ADDR_W-1:0]                  node_addr_q;
  logic                                                node_dense_q;
  route_t                                              node_cover_q;
  logic         [    POOL_ADDR_W-1:0]                  node_base_q;
  logic         [    POS_COUNT_W-1:0]                  node_count_q;
  logic         [    DENSE_WORDS-1:0][ RAM_DATA_W-1:0] header_q;
  logic         [CHUNK_POSITIONS-1:0]                  heads_old_q;
  build_cfg_t                                          build_cfg_q;

  // Path leaves at levels 1 and 2
  leaf_t        [                2:1]                  path_leaf_q;
  leaf_word_t   [                2:1]                  path_word_q;
  logic         [                2:1][POOL_ADDR_W-1:0] path_addr_q;
  logic         [                2:1][            1:0] path_lane_q;
  leaf_t                                               up_leaf_q;
  leaf_t                                               walk_leaf_q;
  logic         [    POOL_ADDR_W-1:0]                  walk_addr_q;
  logic         [                1:0]                  walk_lane_q;

  // Load counters
  logic         [    POS_COUNT_W-1:0]                  push_count_q;
  logic         [    POS_COUNT_W-1:0]                  rsp_count_q;
  logic                                                cover_done_q;

  // Write, commit and free of the node
  store_cmd_t                                          store_cmd;
  store_state_t                                        store;
  logic                                                store_alloc_done;
  logic                                                store_chunk_written;

  // ===========================================================================
  // Entry decode and build configurations
  // ===========================================================================

  delta_route_t                                        entry;
  logic         [                1:0]                  target;
  logic         [     G1_INDEX_W-1:0]                  group;
  logic         [                1:0]                  entry_level;
  logic         [    POOL_ADDR_W-1:0]                  group_addr;
  route_t                                              target_fallback;
  build_cfg_t                                          cfg_rule;
  build_cfg_t                                          cfg_walk1;
  build_cfg_t                                          cfg_walk2;
  build_cfg_t                                          cfg_set1;
  build_cfg_t                                          cfg_set2;
  logic         [         HEAD_W-1:0]                  position_l1;
  logic         [         HEAD_W-1:0]                  position_l2;

  assign entry  = step_seq_ctl.entry;
  assign target = step_seq_ctl.target;
  assign group  = step_seq_ctl.group;

  chn_merge_entry u_entry (
      .delta_merge_len(delta_merge_route.len),
      .entry          (entry),
      .target_level   (target),
      .group_index    (group),
      .up_leaf        (up_leaf_q),
      .entry_level    (entry_level),
      .group_addr     (group_addr),
      .target_fallback(target_fallback),
      .cfg_rule       (cfg_rule),
      .cfg_walk1      (cfg_walk1),
      .cfg_walk2      (cfg_walk2),
      .cfg_set1       (cfg_set1),
      .cfg_set2       (cfg_set2),
      .position_l1    (position_l1),
      .position_l2    (position_l2)
  );

  // The bookkeeping takes the prefix, the sequencer only the fields of a default route
  logic unused_route_bits;

  assign unused_route_bits  = ^delta_merge_route.prefix;

  assign seq_cover_delete   = entry.del;
  assign seq_cover_len      = entry.len;
  assign seq_cover_nh       = entry.nh;
  assign seq_cover_fallback = target_fallback;
  assign seq_cover_ram      = (target == LEVEL_1) ? RAM_COV2 : RAM_COV3;

  // ===========================================================================
  // Node geometry
  // ===========================================================================

  ram_e                        leaf_ram;
  ram_e                        chunk_ram;
  ram_e                        cover_ram;
  pool_e                       leaf_pool;
  pool_e                       chunk_pool;
  logic  [CHUNK_POSITIONS-1:0] decoded_heads;
  logic  [    POS_COUNT_W-1:0] decoded_count;
  logic  [    POOL_ADDR_W-1:0] decoded_base;
  logic  [    POOL_ADDR_W-1:0] path_addr;
  logic  [                1:0] path_lane;
  logic  [         HEAD_W-1:0] path_position;

  assign leaf_ram = (node_level_q == LEVEL_1) ? RAM_LF1 : (node_level_q == LEVEL_2) ? RAM_LF2 : RAM_LF3;
  assign chunk_ram = (node_level_q == LEVEL_2) ? RAM_C2 : RAM_C3;
  assign cover_ram = (node_level_q == LEVEL_2) ? RAM_COV2 : RAM_COV3;
  assign leaf_pool = (node_level_q == LEVEL_1) ? POOL_LF1 : (node_level_q == LEVEL_2) ? POOL_LF2 : POOL_LF3;
  assign chunk_pool = (node_level_q == LEVEL_2) ? POOL_C2 : POOL_C3;
  assign path_position = (node_level_q == LEVEL_1) ? position_l1 : position_l2;

  // Old interval heads, leaf count and segment base
  chn_merge_decode u_decode (
      .header_word  (header_q),
      .header_group (node_level_q == LEVEL_1),
      .header_dense (node_dense_q),
      .decoded_heads(decoded_heads),
      .decoded_count(decoded_count),
      .decoded_base (decoded_base),
      .path_position(path_position),
      .path_addr    (path_addr),
      .path_lane    (path_lane)
  );

  // ===========================================================================
  // Node reads, writes and commits
  // ===========================================================================

  node_state_t node_state;
  node_view_t  view;

  always_comb begin
    node_state              = '0;
    node_state.load_header  = state_q == ST_LOAD_HEADER;
    node_state.load_segment = state_q == ST_LOAD_SEGMENT;
    node_state.walk_read    = state_q == ST_WALK_READ;
    node_state.write        = store.write;
    node_state.commit       = store.commit;
    node_state.level        = node_level_q;
    node_state.leaf_ram     = leaf_ram;
    node_state.chunk_ram    = chunk_ram;
    node_state.cover_ram    = cover_ram;
    node_state.dense        = node_dense_q;
    node_state.addr         = node_addr_q;
    node_state.base         = node_base_q;
    node_state.count        = node_count_q;
    node_state.cover_route  = node_cover_q;
    node_state.walk_addr    = walk_addr_q;
    node_state.push_count   = store.write ? store.push_count : push_count_q;
    node_state.rsp_count    = store.write ? store.rsp_count : rsp_count_q;
    node_state.chunk_count  = store.chunk_count;
    node_state.cover_done   = store.write ? store.cover_done : cover_done_q;
    node_state.alloc_chunk  = store.alloc_chunk;
    node_state.segment_new  = store.segment_new;
    node_state.chunk_new    = store.chunk_new;
    node_state.commit_ram   = store.commit_ram;
    node_state.commit_addr  = store.commit_addr;
    node_state.commit_data  = store.commit_data;
    node_state.group_addr   = group_addr;
    node_state.position     = path_position;
  end

  chn_merge_access u_access (
      .seq_access_node       (node_state),
      .access_seq_view       (view),
      .seq_ramq_push_valid   (seq_ramq_push_valid),
      .seq_ramq_push_req     (seq_ramq_push_req),
      .ramq_seq_count        (ramq_seq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .seq_commit_push       (seq_commit_push),
      .seq_build_load_valid  (seq_build_load_valid),
      .seq_build_load_addr   (seq_build_load_addr),
      .seq_build_load_data   (seq_build_load_data),
      .build_seq_result      (build_seq_result),
      .build_seq_heads_new   (build_seq_heads_new),
      .build_seq_count_before(build_seq_count_before),
      .build_seq_sparse_head (build_seq_sparse_head),
      .seq_build_read_valid  (seq_build_read_valid),
      .seq_build_read_addr   (seq_build_read_addr),
      .build_seq_read_valid  (build_seq_read_valid),
      .build_seq_read_data   (build_seq_read_data)
  );

  // Parent of the node just built, and its pointer leaf word for an in-place commit
  logic                         parent_pointer;
  leaf_word_t                   parent_word;
  logic       [POOL_ADDR_W-1:0] parent_addr;
  logic       [            1:0] parent_lane;
  leaf_word_t                   commit_word;

  assign parent_pointer = (node_level_q == LEVEL_2) ? path_leaf_q[1].kind[1] : path_leaf_q[2].kind[1];
  assign parent_word = (node_level_q == LEVEL_2) ? path_word_q[1] : path_word_q[2];
  assign parent_addr = (node_level_q == LEVEL_2) ? path_addr_q[1] : path_addr_q[2];
  assign parent_lane = (node_level_q == LEVEL_2) ? path_lane_q[1] : path_lane_q[2];

  always_comb begin
    commit_word              = parent_word;
    commit_word[parent_lane] = up_leaf_q;
  end

  // ===========================================================================
  // Step bookkeeping and handshakes
  // ===========================================================================

  logic build_may_start;

  always_comb begin
    seq_step_event            = '0;
    seq_step_event.idle       = state_q == ST_IDLE;
    seq_step_event.closing    = state_q == ST_DONE;
    seq_step_event.build      = state_q == ST_BUILD;
    seq_step_event.alloc_done = store_alloc_done;
    seq_step_event.write      = store.write;
    seq_step_event.parent     = state_q == ST_PARENT;
    seq_step_event.reloc_done = (state_q == ST_RELOC_WAIT) && reloc_seq_done;
    seq_step_event.take_level = entry_level;
  end

  always_comb begin
    seq_step_node                 = '0;
    seq_step_node.level           = node_level_q;
    seq_step_node.alloc_chunk     = store.alloc_chunk;
    seq_step_node.alloc_class     = view.alloc_class;
    seq_step_node.leaf_pool       = leaf_pool;
    seq_step_node.chunk_pool      = chunk_pool;
    seq_step_node.chunk_ram       = chunk_ram;
    seq_step_node.new_words       = view.new_words;
    seq_step_node.new_chunk_words = view.new_chunk_words;
    seq_step_node.new_dense       = view.new_dense;
    seq_step_node.group_addr      = group_addr;
    seq_step_node.segment_new     = store.segment_new;
    seq_step_node.ref_index       = view.ref_index;
    seq_step_node.up_pointer      = up_leaf_q.kind[1];
    seq_step_node.parent_pointer  = parent_pointer;
    seq_step_node.parent_addr     = parent_addr;
    seq_step_node.parent_lane     = parent_lane;
  end

  assign seq_reloc_start = state_q == ST_RELOC;

  assign seq_busy = state_q != ST_IDLE;

  // A rule build may push a pointer per position, so it waits for room in the cover engine. A group
  // loaded ahead is built only once the step before it has ended.
  assign build_may_start = (cover_seq_room || (build_cfg_q.op == BUILD_SET)) && !step_seq_ctl.hold;
  assign seq_build_start = (state_q == ST_BUILD) && build_may_start;
  assign seq_build_cfg = build_cfg_q;
  assign seq_build_heads_old = heads_old_q;

  // ===========================================================================
  // Write, commit and free
  // ===========================================================================

  always_comb begin
    store_cmd        = '0;
    store_cmd.decide = state_q == ST_DECIDE;
    store_cmd.entry  = STORE_NEXT;

    // Default route, a commit of its own
    if ((state_q == ST_IDLE) && step_seq_ctl.take && (entry_level == LEVEL_DEF)) begin
      store_cmd.start = 1'b1;
      store_cmd.entry = STORE_BARRIER;
      store_cmd.commit_ram = RAM_DEF;
      store_cmd.commit_addr = POOL_ADDR_W'(delta_merge_route.vrf);
      store_cmd.commit_data = delta_merge_route.del ? RAM_DATA_W'(delta_merge_route.fallback) :
                               RAM_DATA_W'({1'b1, LEN_W'(0), delta_merge_route.nh});
    end

    // Rebuilt group
    if ((state_q == ST_DECIDE) && (build_cfg_q.op != BUILD_WALK) && (node_level_q == LEVEL_1)) begin
      store_cmd.start = 1'b1;
      if (build_seq_result.changed) begin
        store_cmd.entry = build_seq_result.occupied ? STORE_ALLOC : STORE_WRITE;
        store_cmd.free_push = {1'b0, node_base_q != '0};
        store_cmd.free[0] = '{
            vrf: entry.vrf,
            pool: POOL_LF1,
            size_class: segment_class(node_count_q),
            addr: node_base_q
        };
      end
    end

    // Rebuilt chunk
    if ((state_q == ST_DECIDE) && (build_cfg_q.op != BUILD_WALK) && (node_level_q != LEVEL_1) &&
        build_seq_result.changed) begin
      store_cmd.start = build_seq_result.occupied;
      store_cmd.entry = STORE_ALLOC;
      store_cmd.free_push = {2{!node_empty_q}};
      store_cmd.free[0] = '{
          vrf: entry.vrf,
          pool: chunk_pool,
          size_class: node_dense_q ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE),
          addr: node_addr_q
      };
      store_cmd.free[1] = '{
          vrf: entry.vrf,
          pool: leaf_pool,
          size_class: segment_class(node_count_q),
          addr: node_base_q
      };
    end

    // Pointer rewrite in the parent
    if ((state_q == ST_PARENT) && parent_pointer && up_leaf_q.kind[1]) begin
      store_cmd.start = 1'b1;
      store_cmd.entry = STORE_BARRIER;
      store_cmd.commit_ram = (node_level_q == LEVEL_2) ? RAM_LF1 : RAM_LF2;
      store_cmd.commit_addr = parent_addr;
      store_cmd.commit_data = RAM_DATA_W'(commit_word);
    end
  end

  chn_merge_commit u_commit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_commit_cmd           (store_cmd),
      .commit_seq_state         (store),
      .commit_seq_alloc_done    (store_alloc_done),
      .commit_seq_chunk_written (store_chunk_written),
      .access_commit_read_issue (view.read_issue),
      .access_commit_chunk_push (view.chunk_push),
      .access_commit_cover_push (view.cover_copy_push),
      .access_commit_new_words  (view.new_words),
      .access_commit_chunk_words(view.new_chunk_words),
      .access_commit_group_word (view.group_word),
      .access_commit_clear      (view.commit_clear),
      .seq_commit_level         (node_level_q),
      .seq_commit_group_addr    (group_addr),
      .build_commit_occupied    (build_seq_result.occupied),
      .build_commit_read_valid  (build_seq_read_valid),
      .ramq_commit_barrier      (ramq_seq_barrier),
      .merge_alloc_req_valid    (merge_alloc_req_valid),
      .alloc_merge_req_ready    (alloc_merge_req_ready),
      .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (alloc_merge_free_ready),
      .merge_alloc_free         (merge_alloc_free)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      node_level_q <= LEVEL_1;
      node_empty_q <= 1'b0;
      node_addr_q  <= '0;
      node_dense_q <= 1'b0;
      node_cover_q <= '0;
      node_base_q  <= '0;
      node_count_q <= '0;
      build_cfg_q  <= '0;
      heads_old_q  <= '0;
      path_leaf_q  <= '0;
      path_word_q  <= '0;
      path_addr_q  <= '0;
      path_lane_q  <= '0;
      up_leaf_q    <= '0;
      walk_leaf_q  <= '0;
      walk_addr_q  <= '0;
      walk_lane_q  <= '0;
      push_count_q <= '0;
      rsp_count_q  <= '0;
      cover_done_q <= 1'b0;
    end else begin
      case (state_q)

        // Take
        ST_IDLE: begin
          if (step_seq_ctl.take) begin
            state_q <= (entry_level == LEVEL_DEF) ? ST_STORE : ST_GROUP_START;
          end else if (step_seq_ctl.resume) begin
            // Resume at the next group, read again from the RAMs
            state_q <= ST_GROUP_START;
          end
        end

        ST_GROUP_START: begin
          node_level_q <= LEVEL_1;
          node_empty_q <= 1'b0;
          build_cfg_q  <= (target == LEVEL_1) ? cfg_rule : cfg_walk1;
          push_count_q <= '0;
          rsp_count_q  <= '0;
          state_q      <= ST_LOAD_HEADER;
        end

        // Node load, header words then leaf segment
        ST_LOAD_HEADER: begin
          if (view.header_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (view.cover_rsp) begin
            node_cover_q <= view.cover_route;
            cover_done_q <= 1'b1;
          end
          if (view.header_rsp) begin
            header_q[rsp_count_q[1:0]] <= view.header_data;
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if ((rsp_count_q == POS_COUNT_W'(view.header_words)) && ((node_level_q == LEVEL_1) || cover_done_q)) begin
            state_q <= ST_LOAD_DECODE;
          end
        end

        ST_LOAD_DECODE: begin
          heads_old_q  <= decoded_heads;
          node_count_q <= decoded_count;
          node_base_q  <= decoded_base;
          walk_addr_q  <= path_addr;
          walk_lane_q  <= path_lane;
          push_count_q <= '0;
          rsp_count_q  <= '0;
          cover_done_q <= 1'b0;
          state_q      <= (build_cfg_q.op == BUILD_WALK) ? ST_WALK_READ : ST_LOAD_SEGMENT;
        end

        // Walk through an ancestor reads only the leaf word on the path
        ST_WALK_READ: begin
          if (view.walk_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (view.leaf_rsp) begin
            walk_leaf_q <= view.walk_word[walk_lane_q];
            if (node_level_q == LEVEL_1) begin
              path_leaf_q[1] <= view.walk_word[walk_lane_q];
              path_word_q[1] <= view.walk_word;
              path_addr_q[1] <= walk_addr_q;
              path_lane_q[1] <= walk_lane_q;
            end else begin
              path_leaf_q[2] <= view.walk_word[walk_lane_q];
              path_word_q[2] <= view.walk_word;
              path_addr_q[2] <= walk_addr_q;
              path_lane_q[2] <= walk_lane_q;
            end
            state_q <= ST_DECIDE;
          end
        end

        ST_LOAD_SEGMENT: begin
          if (view.segment_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (view.leaf_rsp) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (rsp_count_q == view.old_words) begin
            state_q <= ST_BUILD;
          end
        end

        // Stream through the builder
        ST_BUILD: begin
          if (build_may_start) begin
            state_q <= ST_BUILD_WAIT;
          end
        end

        ST_BUILD_WAIT: begin
          if (build_seq_done) begin
            state_q <= ST_DECIDE;
          end
        end

        ST_DECIDE: begin
          push_count_q <= '0;
          rsp_count_q  <= '0;
          cover_done_q <= 1'b0;

          if (build_cfg_q.op == BUILD_WALK) begin
            if (walk_leaf_q.kind[1]) begin
              // Descend into the existing chunk
              node_level_q <= node_level_q + 1'b1;
              node_empty_q <= 1'b0;
              node_addr_q  <= POOL_ADDR_W'(walk_leaf_q.data);
              node_dense_q <= walk_leaf_q.kind == LEAF_DENSE_PTR;
              build_cfg_q  <= (target == node_level_q + 1'b1) ? cfg_rule : cfg_walk2;
              state_q      <= ST_LOAD_HEADER;
            end else if (entry.del) begin
              state_q <= ST_DONE;
            end else begin
              // Create below a route or empty leaf, both levels at once if needed
              node_level_q <= target;
              node_empty_q <= 1'b1;
              node_dense_q <= 1'b0;
              node_cover_q <= ((target == LEVEL_3) && (node_level_q == LEVEL_1)) ? '0 : leaf_route(walk_leaf_q);
              node_count_q <= POS_COUNT_W'(1);
              heads_old_q <= CHUNK_POSITIONS'(1);
              build_cfg_q <= cfg_rule;
              build_cfg_q.empty_node <= 1'b1;
              path_leaf_q[2] <= (node_level_q == LEVEL_1) ? '0 : walk_leaf_q;
              state_q <= ST_BUILD;
            end
          end else if (node_level_q == LEVEL_1) begin
            state_q <= ST_STORE;
          end else if (!build_seq_result.changed) begin
            state_q <= ST_DONE;
          end else if (build_seq_result.occupied) begin
            state_q <= ST_STORE;
          end else begin
            // Chunk removal, the parent takes the cover
            up_leaf_q <= route_leaf(node_cover_q);
            state_q   <= ST_PARENT;
          end
        end

        // New blocks written, then linked into the parent or committed and freed
        ST_STORE: begin
          if (store_chunk_written) begin
            up_leaf_q.kind <= view.new_dense ? LEAF_DENSE_PTR : LEAF_SPARSE_PTR;
            up_leaf_q.data <= PTR_W'(store.chunk_new);
            state_q        <= ST_PARENT;
          end else if (store.done) begin
            state_q <= ST_DONE;
          end
        end

        // Link the new node into its parent
        ST_PARENT: begin
          push_count_q <= '0;
          rsp_count_q  <= '0;
          cover_done_q <= 1'b0;
          if (parent_pointer && up_leaf_q.kind[1]) begin
            state_q <= ST_STORE;
          end else if (node_level_q == LEVEL_2) begin
            node_level_q <= LEVEL_1;
            node_empty_q <= 1'b0;
            build_cfg_q  <= cfg_set1;
            state_q      <= ST_LOAD_HEADER;
          end else begin
            node_level_q <= LEVEL_2;
            build_cfg_q  <= cfg_set2;
            node_addr_q  <= POOL_ADDR_W'(path_leaf_q[1].data);
            node_dense_q <= path_leaf_q[1].kind == LEAF_DENSE_PTR;
            if (path_leaf_q[1].kind[1]) begin
              node_empty_q <= 1'b0;
              state_q      <= ST_LOAD_HEADER;
            end else begin
              node_empty_q           <= 1'b1;
              node_cover_q           <= leaf_route(path_leaf_q[1]);
              node_count_q           <= POS_COUNT_W'(1);
              heads_old_q            <= CHUNK_POSITIONS'(1);
              build_cfg_q.empty_node <= 1'b1;
              state_q                <= ST_BUILD;
            end
          end
        end

        // End of a step: covers drained, then the reserve back, then retire or suspend
        ST_DONE: begin
          if (ramq_seq_idle && step_seq_ctl.lent) begin
            state_q <= ST_QUIET;
          end else if (step_seq_ctl.done) begin
            state_q <= ST_IDLE;
          end else if (step_seq_ctl.ahead) begin
            // Next group of the long entry, loaded while the covers drain
            state_q <= ST_GROUP_START;
          end
        end

        // Return of the merge reserve once every free has reached the free lists
        ST_QUIET: begin
          if (alloc_merge_quiet) begin
            state_q <= ST_RELOC;
          end
        end

        ST_RELOC: begin
          state_q <= ST_RELOC_WAIT;
        end

        ST_RELOC_WAIT: begin
          if (reloc_seq_done) begin
            state_q <= ST_DONE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
