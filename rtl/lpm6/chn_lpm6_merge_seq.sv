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
    output logic                             seq_intake_present,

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

    // Cover rewrite
    output logic      seq_cover_start,
    output logic      seq_cover_delete,
    output l6_route_t seq_cover_route,
    input  logic      cover_seq_busy,
    input  logic      cover_seq_present
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_DEF_READ,
    ST_DEF_WAIT,
    ST_GROUP,
    ST_HEADER_READ,
    ST_HEADER_WAIT,
    ST_DECODE,
    ST_LEAF_ADDR,
    ST_LEAF_READ,
    ST_LEAF_WAIT,
    ST_STEP,
    ST_SEGMENT,
    ST_BUILD,
    ST_BUILD_WAIT,
    ST_DECIDE,
    ST_STORE,
    ST_STORE_WAIT,
    ST_CHILD_READ,
    ST_CHILD_WAIT,
    ST_COMMIT,
    ST_COMMIT_WAIT,
    ST_COVERS,
    ST_COVERS_WAIT,
    ST_FINISH,
    ST_RELOC,
    ST_RELOC_WAIT
  } state_e;

  // Work of the node being built
  typedef enum logic [1:0] {
    JOB_ROUTE,
    JOB_NEW,
    JOB_BRANCH,
    JOB_PARENT
  } job_e;

  // Case found by the walk
  typedef enum logic [1:0] {
    CASE_REBUILD,
    CASE_NEW,
    CASE_ABOVE,
    CASE_BRANCH
  } case_e;

  state_e                                                 state_q;
  job_e                                                   job_q;
  case_e                                                  case_q;
  logic                                                   walk_q;
  logic                                                   after_covers_q;
  logic                                                   parent_index_q;
  logic                                                   present_q;

  // Entry and long-entry groups
  l6_delta_route_t                                        entry;
  logic            [     L6_STAGE_W-1:0]                  route_stage;
  build_op_e                                              entry_rule;
  l6_leaf_t                                               entry_leaf;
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
  logic                                                   child_read_q;
  logic                                                   collapse_check_q;
  m6_reloc_t                                              reloc_rec_q;
  logic                                                   reloc_done_q;
  logic                                                   covers_run_q;

  // New nodes and the pending commit
  l6_leaf_t                                               child_leaf_q;
  logic            [     L6_STAGE_W-1:0]                  branch_stage_q;
  logic                                                   commit_target_q;
  l6_leaf_t                                               commit_leaf_q;
  logic                                                   commit_cover_q;
  l6_route_t                                              child_cover_q;
  m6_store_cmd_t                                          store_cmd_q;

  assign entry = intake_seq_entry;

  chn_lpm6_merge_entry u_entry (
      .entry            (entry),
      .entry_stage      (route_stage),
      .entry_rule       (entry_rule),
      .entry_leaf       (entry_leaf),
      .entry_cover_route(entry_cover_route),
      .entry_range_low  (range_low),
      .entry_range_high (range_high)
  );

  assign seq_cover_delete = entry.del;
  assign seq_cover_route  = entry_cover_route;

  // ===========================================================================
  // Node geometry and decode
  // ===========================================================================

  logic                          node_group;
  l6_ram_t                       header_ram;
  l6_ram_t                       cover_ram;
  l6_ram_t                       leaf_ram;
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

  assign node_group = node_stage_q == L6_STAGE_W'(1);
  // RAM numbers follow the node's stage a cycle later, off the queue push
  // path, and requests wait for them
  logic    [L6_STAGE_W-1:0] ram_stage_q;
  l6_ram_t                  header_ram_q;
  l6_ram_t                  cover_ram_q;
  l6_ram_t                  leaf_ram_q;
  logic                     rams_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_stage_q  <= '0;
      header_ram_q <= '0;
      cover_ram_q  <= '0;
      leaf_ram_q   <= '0;
    end else begin
      ram_stage_q  <= node_stage_q;
      header_ram_q <= node_group ? l6_ram_t'(L6_RAM_G1) : l6_ram_chunk(32'(node_stage_q));
      cover_ram_q  <= l6_ram_cover(32'(node_stage_q));
      leaf_ram_q   <= node_group ? l6_ram_t'(L6_RAM_LF1) : l6_ram_leaf(32'(node_stage_q));
    end
  end

  assign rams_ready = ram_stage_q == node_stage_q;
  assign header_ram = header_ram_q;
  assign cover_ram  = cover_ram_q;
  assign leaf_ram   = leaf_ram_q;
  assign header_words = (!node_group && node_dense_q) ? 3'd4 : 3'd1;
  assign old_words    = segment_words(count_q);
  // The position is registered while the header words arrive, off the decode path
  logic [HEAD_W-1:0] node_position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_position_q <= '0;
    end else if (state_q == ST_HEADER_WAIT) begin
      node_position_q <= m6_position(entry.prefix, node_stage_q);
    end
  end

  assign node_position = node_position_q;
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

  assign path_code = code_word_t'(header_q[node_group?2'd0 : node_position_q[7:6]]);
  assign path_sparse = sparse_word_t'(header_q[0]);
  assign pick_bits = path_code.codeword[node_position_q[5:4]] & ({CODEWORD_W{1'b1}} >> (4'd15 - node_position_q[3:0]));

  always_comb begin
    pick_heads = '0;
    for (int unsigned k = 1; k < SPARSE_HEADS; k++) begin
      if ((4'(k) < path_sparse.count) && (path_sparse.head[k] <= node_position_q)) begin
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
    end else if (state_q == ST_DECODE) begin
      pick_ones_q   <= pick_ones;
      pick_offset_q <= path_code.offset[node_position_q[5:4]];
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

  // ===========================================================================
  // Path compare against the prefix
  // ===========================================================================

  // First byte above min(node stage, route stage) where the node's path and
  // the prefix differ
  logic [L6_STAGE_W-1:0] limit;
  logic                  path_differs_now;
  logic [L6_STAGE_W-1:0] differ_byte_now;
  logic                  path_differs;
  logic [L6_STAGE_W-1:0] differ_byte;

  assign limit = (node_stage_q < route_stage) ? node_stage_q : route_stage;

  always_comb begin
    path_differs_now = 1'b0;
    differ_byte_now  = '0;
    for (int b = L6_STAGES - 1; b >= 0; b--) begin
      if ((L6_STAGE_W'(b) < limit) && (node_cover_q.path[L6_PATH_W-1-8*b-:8] != entry.prefix[L6_ADDR_W-1-8*b-:8])) begin
        path_differs_now = 1'b1;
        differ_byte_now  = L6_STAGE_W'(b);
      end
    end
  end

  // The compare is registered. The cover word lands at least a cycle before
  // the node is decoded, so the decode sees the compare of its own path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_differs <= 1'b0;
      differ_byte  <= '0;
    end else begin
      path_differs <= path_differs_now;
      differ_byte  <= differ_byte_now;
    end
  end

  // Byte of the existing child at the stage of a new node above it
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HEAD_W-1:0] path_byte(input l6_cover_word_t word, input logic [L6_STAGE_W-1:0] stage);
    return m6_position({word.path, 8'h00}, stage);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Build configurations
  // ===========================================================================

  function automatic m6_build_cfg_t cfg_node(input logic [L6_STAGE_W-1:0] stage);
    m6_build_cfg_t cfg;
    cfg               = '0;
    cfg.last_position = (stage == L6_STAGE_W'(1)) ? HEAD_W'(GROUP_POSITIONS - 1) : HEAD_W'(CHUNK_POSITIONS - 1);
    cfg.level_top     = m6_level_top(stage);
    return cfg;
  endfunction

  m6_build_cfg_t cfg_route;
  m6_build_cfg_t cfg_new;

  always_comb begin
    cfg_route            = cfg_node(route_stage);
    cfg_route.op         = entry_rule;
    cfg_route.range_low  = range_low;
    cfg_route.range_high = range_high;
    cfg_route.route_len  = entry.len;
    cfg_route.new_leaf   = entry_leaf;
    cfg_new              = cfg_route;
    cfg_new.empty_node   = 1'b1;
  end

  // ===========================================================================
  // Commit words
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  m6_path_node_t commit_node;
  l6_pointer_t   child_pointer;
  // verilator lint_on UNUSEDSIGNAL
  l6_leaf_word_t commit_word;

  assign commit_node = path_q[commit_target_q?(parent_index_q?2 : 1) : 1];

  // Parent of a stored node: the route node's parent, or that of a rebuilt parent
  // verilator lint_off UNUSEDSIGNAL
  m6_path_node_t reloc_parent;
  // verilator lint_on UNUSEDSIGNAL

  assign reloc_parent  = path_q[(job_q==JOB_PARENT)?(parent_index_q?2 : 1) : 1];
  assign child_pointer = m6_leaf_pointer(child_leaf_q);

  always_comb begin
    commit_word                        = commit_node.leaf_word;
    commit_word[commit_node.leaf_lane] = commit_leaf_q;
  end

  // Leaf on the walk and read data of single words
  l6_leaf_t       step_leaf;
  l6_ram_t        child_cover_ram;
  // verilator lint_off UNUSEDSIGNAL
  l6_pointer_t    step_pointer;
  l6_cover_word_t child_rsp_word;
  l6_route_t      default_rsp;
  // verilator lint_on UNUSEDSIGNAL

  assign step_leaf    = path_q[0].leaf_word[path_q[0].leaf_lane];
  assign step_pointer = m6_leaf_pointer(step_leaf);
  // Registered like the node's RAM numbers; the child read waits a cycle for it
  logic    [L6_STAGE_W-1:0] child_stage_q;
  l6_ram_t                  child_cover_ram_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_stage_q     <= '0;
      child_cover_ram_q <= '0;
    end else begin
      child_stage_q     <= child_pointer.stage;
      child_cover_ram_q <= l6_ram_cover(32'(child_pointer.stage));
    end
  end

  assign child_cover_ram = child_cover_ram_q;
  assign child_rsp_word  = l6_cover_word_t'(ram_merge_rsp[child_cover_ram].rdata[L6_COVER_W-1:0]);
  assign default_rsp     = l6_route_t'(ram_merge_rsp[L6_RAM_DEF].rdata[L6_ROUTE_W-1:0]);

  // Child cover once this entry's rule has applied to it
  // verilator lint_off UNUSEDSIGNAL
  l6_route_t child_cover_after;
  // verilator lint_on UNUSEDSIGNAL

  logic      child_cover_match;

  assign child_cover_match = (job_q == JOB_ROUTE) && build_seq_result.pointer_in_range &&
                             child_rsp_word.cover_route.valid && (child_rsp_word.cover_route.len == entry.len);
  assign child_cover_after = child_cover_match ? entry_cover_route : child_rsp_word.cover_route;

  // ===========================================================================
  // Requests and handshakes
  // ===========================================================================

  logic header_room;
  logic cover_room;
  logic header_issue;
  logic cover_issue;

  assign header_room = ramq_seq_count[header_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign cover_room = ramq_seq_count[cover_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign header_issue = (state_q == ST_HEADER_READ) && rams_ready && (push_count_q != POS_COUNT_W'(header_words)) &&
                        header_room;
  assign cover_issue  = (state_q == ST_HEADER_READ) && rams_ready && !node_group && !cover_sent_q && !header_issue &&
                        cover_room;

  always_comb begin
    seq_ramq_push_valid = 1'b0;
    seq_ramq_push       = '0;
    case (state_q)
      ST_DEF_READ: begin
        seq_ramq_push_valid = ramq_seq_count[L6_RAM_DEF] == '0;
        seq_ramq_push.ram   = l6_ram_t'(L6_RAM_DEF);
        seq_ramq_push.addr  = POOL_ADDR_W'(entry.vrf);
      end
      ST_HEADER_READ: begin
        seq_ramq_push_valid = header_issue || cover_issue;
        seq_ramq_push.ram = header_issue ? header_ram : cover_ram;
        // Blocks are aligned to their size, so a word offset is ORed in
        seq_ramq_push.addr  = header_issue ? (node_group ? group_addr : (node_addr_q | POOL_ADDR_W'(push_count_q[1:0]))) :
                              node_addr_q;
      end
      ST_LEAF_READ: begin
        seq_ramq_push_valid = rams_ready && (ramq_seq_count[leaf_ram] == '0);
        seq_ramq_push.ram   = leaf_ram;
        seq_ramq_push.addr  = path_q[0].leaf_addr;
      end
      ST_SEGMENT: begin
        seq_ramq_push_valid = rams_ready && (push_count_q != old_words) &&
                              (ramq_seq_count[leaf_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));
        seq_ramq_push.ram = leaf_ram;
        seq_ramq_push.addr = base_q | POOL_ADDR_W'(push_count_q);
      end
      ST_CHILD_READ: begin
        seq_ramq_push_valid = (child_stage_q == child_pointer.stage) && (ramq_seq_count[child_cover_ram] == '0);
        seq_ramq_push.ram   = child_cover_ram;
        seq_ramq_push.addr  = child_pointer.addr;
      end
      default: ;
    endcase
  end

  assign seq_build_load_valid = (state_q == ST_SEGMENT) && ram_merge_rsp[leaf_ram].valid;
  assign seq_build_load_addr  = BUF_ADDR_W'(rsp_count_q);
  assign seq_build_load_data  = ram_merge_rsp[leaf_ram].rdata[M6_LEAF_WORD_W-1:0];
  assign seq_build_start      = state_q == ST_BUILD;
  assign seq_build_cfg        = cfg_q;
  assign seq_build_heads_old  = heads_q;

  assign seq_store_start      = (state_q == ST_STORE) || (state_q == ST_COMMIT);
  assign seq_store_cmd        = store_cmd_q;

  assign seq_cover_start      = state_q == ST_COVERS;

  // A step that placed a block in a reserve page returns the page before it ends
  logic reloc_pending;

  assign reloc_pending      = (reloc_rec_q.segment_lent || reloc_rec_q.chunk_lent) && !reloc_done_q;
  assign seq_reloc_start    = state_q == ST_RELOC;
  assign seq_reloc_rec      = reloc_rec_q;
  assign seq_store_step     = state_q == ST_GROUP;
  assign seq_intake_done    = (state_q == ST_FINISH) && ramq_seq_idle && !cover_seq_busy && !reloc_pending;
  assign seq_intake_present = present_q || (covers_run_q && cover_seq_present);

  // Frees of a node the decision replaces or removes
  logic replace_node;
  logic replace_group;

  always_comb begin
    seq_store_free_push = '0;
    seq_store_free = '0;
    seq_store_free[0] = '{
        vrf: entry.vrf,
        pool: node_group ? l6_pool_t'(L6_POOL_LF1) : l6_pool_leaf(32'(node_stage_q)),
        size_class: segment_class(count_q),
        addr: base_q
    };
    seq_store_free[1] = '{
        vrf: entry.vrf,
        pool: l6_pool_chunk(32'(node_stage_q)),
        size_class: node_dense_q ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE),
        addr: node_addr_q
    };
    if (replace_group) begin
      seq_store_free_push = 2'b01;
    end else if (replace_node) begin
      seq_store_free_push = 2'b11;
    end
  end

  assign replace_group = (state_q == ST_DECIDE) && node_group && build_seq_result.changed && (base_q != '0);
  assign replace_node  = (state_q == ST_DECIDE) && !node_group && !node_empty_q && build_seq_result.changed;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic read_rsp_header;
  logic read_rsp_cover;

  assign read_rsp_header = ram_merge_rsp[header_ram].valid && (state_q == ST_HEADER_WAIT || state_q == ST_HEADER_READ);
  assign read_rsp_cover = !node_group && ram_merge_rsp[cover_ram].valid &&
                          (state_q == ST_HEADER_WAIT || state_q == ST_HEADER_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      job_q            <= JOB_ROUTE;
      case_q           <= CASE_REBUILD;
      walk_q           <= 1'b0;
      after_covers_q   <= 1'b0;
      parent_index_q   <= 1'b0;
      present_q        <= 1'b0;
      group_q          <= '0;
      path_q           <= '0;
      node_stage_q     <= L6_STAGE_W'(1);
      node_addr_q      <= '0;
      node_dense_q     <= 1'b0;
      node_empty_q     <= 1'b0;
      node_cover_q     <= '0;
      header_q         <= '0;
      heads_q          <= '0;
      count_q          <= '0;
      base_q           <= '0;
      cfg_q            <= '0;
      new_cover_q      <= '0;
      push_count_q     <= '0;
      rsp_count_q      <= '0;
      cover_sent_q     <= 1'b0;
      cover_got_q      <= 1'b0;
      child_read_q     <= 1'b0;
      collapse_check_q <= 1'b0;
      covers_run_q     <= 1'b0;
      reloc_rec_q      <= '0;
      reloc_done_q     <= 1'b0;
      child_leaf_q     <= '0;
      branch_stage_q   <= '0;
      commit_target_q  <= 1'b0;
      commit_leaf_q    <= '0;
      commit_cover_q   <= 1'b0;
      child_cover_q    <= '0;
      store_cmd_q      <= '0;
    end else begin
      case (state_q)

        // Take
        ST_IDLE: begin
          present_q    <= 1'b0;
          covers_run_q <= 1'b0;
          reloc_rec_q  <= '0;
          reloc_done_q <= 1'b0;
          if (intake_seq_start) begin
            group_q <= intake_seq_group;
            state_q <= (entry.len == '0) ? ST_DEF_READ : ST_GROUP;
          end
        end

        // Default route, read for the route count and then written on a token
        ST_DEF_READ: begin
          if (seq_ramq_push_valid) begin
            state_q <= ST_DEF_WAIT;
          end
        end

        ST_DEF_WAIT: begin
          if (ram_merge_rsp[L6_RAM_DEF].valid) begin
            present_q <= default_rsp.valid;
            store_cmd_q <= '0;
            store_cmd_q.kind <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            store_cmd_q.commit.ram <= l6_ram_t'(L6_RAM_DEF);
            store_cmd_q.commit.addr <= POOL_ADDR_W'(entry.vrf);
            store_cmd_q.commit.data         <= L6_RAM_DATA_W'(entry.del ? l6_route_t'('0) :
                                                             l6_route_t'({1'b1, L6_LEN_W'(0), entry.nh}));
            after_covers_q <= 1'b0;
            state_q <= ST_COMMIT;
          end
        end

        // Walk from the group along the prefix
        ST_GROUP: begin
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
          reloc_rec_q     <= '0;
          reloc_done_q    <= 1'b0;
          push_count_q    <= '0;
          rsp_count_q     <= '0;
          cover_sent_q    <= 1'b0;
          cover_got_q     <= 1'b0;
          state_q         <= ST_HEADER_READ;
        end

        ST_HEADER_READ, ST_HEADER_WAIT: begin
          if (header_issue) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (cover_issue) begin
            cover_sent_q <= 1'b1;
          end
          if ((push_count_q == POS_COUNT_W'(header_words)) && (node_group || cover_sent_q)) begin
            state_q <= ST_HEADER_WAIT;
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
          if ((state_q == ST_HEADER_WAIT) && (rsp_count_q == POS_COUNT_W'(header_words)) &&
              (node_group || cover_got_q)) begin
            state_q <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          heads_q      <= decoded_heads;
          count_q      <= decoded_count;
          base_q       <= decoded_base;
          push_count_q <= '0;
          rsp_count_q  <= '0;
          if (!walk_q) begin
            state_q <= ST_SEGMENT;
          end else if (!node_group && (path_differs || (node_stage_q > route_stage))) begin
            // The prefix leaves the path above this node, or the node lies deeper
            if (entry.del) begin
              state_q <= ST_FINISH;
            end else begin
              case_q         <= path_differs ? CASE_BRANCH : CASE_ABOVE;
              branch_stage_q <= differ_byte;
              job_q          <= JOB_NEW;
              cfg_q          <= cfg_new;
              if (!path_differs) begin
                cfg_q.set_valid       <= 2'b01;
                cfg_q.set_position[0] <= path_byte(node_cover_q, route_stage);
                cfg_q.set_leaf[0]     <= path_q[1].leaf_word[path_q[1].leaf_lane];
              end
              new_cover_q.path        <= m6_path(entry.prefix, route_stage);
              new_cover_q.cover_route <= path_differs ? '0 : node_cover_q.cover_route;
              node_stage_q            <= route_stage;
              node_empty_q            <= 1'b1;
              state_q                 <= ST_BUILD;
            end
          end else if (node_stage_q == route_stage) begin
            job_q   <= JOB_ROUTE;
            case_q  <= CASE_REBUILD;
            cfg_q   <= cfg_route;
            state_q <= ST_SEGMENT;
          end else begin
            state_q <= ST_LEAF_ADDR;
          end
        end

        ST_LEAF_ADDR: begin
          path_q[0].leaf_addr <= leaf_index[POOL_ADDR_W+1:2];
          path_q[0].leaf_lane <= leaf_index[1:0];
          state_q             <= ST_LEAF_READ;
        end

        ST_LEAF_READ: begin
          if (seq_ramq_push_valid) begin
            state_q <= ST_LEAF_WAIT;
          end
        end

        ST_LEAF_WAIT: begin
          if (ram_merge_rsp[leaf_ram].valid) begin
            path_q[0].leaf_word <= l6_leaf_word_t'(ram_merge_rsp[leaf_ram].rdata[M6_LEAF_WORD_W-1:0]);
            state_q             <= ST_STEP;
          end
        end

        ST_STEP: begin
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
            state_q                   <= ST_HEADER_READ;
          end else if (entry.del) begin
            state_q <= ST_FINISH;
          end else begin
            // New route node below a route or empty leaf
            case_q                  <= CASE_NEW;
            job_q                   <= JOB_NEW;
            cfg_q                   <= cfg_new;
            new_cover_q.path        <= m6_path(entry.prefix, route_stage);
            new_cover_q.cover_route <= m6_leaf_route(step_leaf);
            node_stage_q            <= route_stage;
            node_empty_q            <= 1'b1;
            state_q                 <= ST_BUILD;
          end
        end

        // Old leaf segment into the builder
        ST_SEGMENT: begin
          if (seq_ramq_push_valid) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (seq_build_load_valid) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if ((rsp_count_q + POS_COUNT_W'(seq_build_load_valid)) == old_words) begin
            state_q <= ST_BUILD;
          end
        end

        ST_BUILD: begin
          if (node_empty_q) begin
            heads_q <= CHUNK_POSITIONS'(1);
          end
          state_q <= ST_BUILD_WAIT;
        end

        ST_BUILD_WAIT: begin
          if (build_seq_done) begin
            state_q <= ST_DECIDE;
          end
        end

        // What the built node leads to
        ST_DECIDE: begin
          store_cmd_q            <= '0;
          store_cmd_q.stage      <= node_stage_q;
          store_cmd_q.kind       <= node_group ? M6_STORE_GROUP : M6_STORE_CHUNK;
          store_cmd_q.cover_word <= node_empty_q ? new_cover_q : node_cover_q;
          if (job_q == JOB_ROUTE) begin
            present_q      <= present_q || build_seq_result.present;
            after_covers_q <= 1'b1;
          end
          if (entry.del && ((job_q == JOB_ROUTE) || (job_q == JOB_PARENT)) && !node_group &&
              !build_seq_result.routes && (build_seq_result.pointers == 2'd1)) begin
            // A node with one pointer and no route leaf still holds a route if
            // its child's cover is valid, so that cover is read first
            collapse_check_q <= 1'b1;
            child_leaf_q     <= build_seq_result.pointer_leaf;
            child_cover_q    <= node_cover_q.cover_route;
            commit_target_q  <= job_q == JOB_PARENT;
            state_q          <= ST_CHILD_READ;
          end else if ((job_q == JOB_ROUTE) && !build_seq_result.changed) begin
            state_q <= ST_COVERS;
          end else if ((job_q == JOB_ROUTE) && !node_group && !build_seq_result.occupied) begin
            // Removal, the parent position takes the cover
            job_q                 <= JOB_PARENT;
            parent_index_q        <= 1'b1;
            walk_q                <= 1'b0;
            after_covers_q        <= 1'b0;
            cfg_q                 <= cfg_node(path_q[1].stage);
            cfg_q.set_valid       <= 2'b01;
            cfg_q.set_position[0] <= m6_position(entry.prefix, path_q[1].stage);
            cfg_q.set_leaf[0]     <= m6_route_leaf(node_cover_q.cover_route);
            node_stage_q          <= path_q[1].stage;
            node_addr_q           <= path_q[1].addr;
            node_dense_q          <= path_q[1].dense;
            node_empty_q          <= 1'b0;
            push_count_q          <= '0;
            rsp_count_q           <= '0;
            cover_sent_q          <= 1'b0;
            cover_got_q           <= 1'b0;
            state_q               <= ST_HEADER_READ;
          end else begin
            state_q <= ST_STORE;
          end
        end

        ST_STORE: begin
          state_q <= ST_STORE_WAIT;
        end

        ST_STORE_WAIT: begin
          if (store_seq_done) begin
            // Blocks and referrer of the node, should its copy sit in a reserve page
            reloc_rec_q <= store_seq_reloc;
            if (node_group) begin
              reloc_rec_q.ref_ram  <= l6_ram_t'(L6_RAM_G1);
              reloc_rec_q.ref_addr <= group_addr;
            end else begin
              reloc_rec_q.ref_ram <= (reloc_parent.stage == L6_STAGE_W'(1)) ? l6_ram_t'(L6_RAM_LF1) : l6_ram_leaf(
                  32'(reloc_parent.stage)
              );
              reloc_rec_q.ref_addr <= reloc_parent.leaf_addr;
              reloc_rec_q.ref_lane <= reloc_parent.leaf_lane;
            end
            store_cmd_q              <= '0;
            store_cmd_q.kind         <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            commit_leaf_q            <= store_seq_pointer;
            commit_cover_q           <= 1'b0;
            if (node_group) begin
              store_cmd_q.commit.ram  <= l6_ram_t'(L6_RAM_G1);
              store_cmd_q.commit.addr <= group_addr;
              store_cmd_q.commit.data <= L6_RAM_DATA_W'(store_seq_group_word);
              state_q                 <= ST_COMMIT;
            end else if ((job_q == JOB_NEW) && (case_q == CASE_NEW)) begin
              // Parent rebuilt with a pointer at the prefix position
              job_q                 <= JOB_PARENT;
              parent_index_q        <= 1'b0;
              walk_q                <= 1'b0;
              cfg_q                 <= cfg_node(path_q[0].stage);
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
              state_q               <= ST_HEADER_READ;
            end else if ((job_q == JOB_NEW) && (case_q == CASE_BRANCH)) begin
              // Branch node where the paths part, over the child and the new node
              job_q                   <= JOB_BRANCH;
              cfg_q                   <= cfg_node(branch_stage_q);
              cfg_q.empty_node        <= 1'b1;
              cfg_q.set_valid         <= 2'b11;
              cfg_q.set_position[0]   <= path_byte(path_q[0].cover_word, branch_stage_q);
              cfg_q.set_leaf[0]       <= path_q[1].leaf_word[path_q[1].leaf_lane];
              cfg_q.set_position[1]   <= m6_position(entry.prefix, branch_stage_q);
              cfg_q.set_leaf[1]       <= store_seq_pointer;
              new_cover_q.path        <= m6_path(entry.prefix, branch_stage_q);
              new_cover_q.cover_route <= path_q[0].cover_word.cover_route;
              node_stage_q            <= branch_stage_q;
              node_empty_q            <= 1'b1;
              state_q                 <= ST_BUILD;
            end else begin
              // Pointer rewritten in place, with the cover of a child that changes parent
              commit_target_q <= (job_q == JOB_PARENT);
              commit_cover_q  <= (job_q == JOB_NEW) || (job_q == JOB_BRANCH);
              if (job_q == JOB_BRANCH) begin
                child_cover_q <= '0;
              end else if ((path_byte(
                      path_q[0].cover_word, route_stage
                  ) >= range_low) && (path_byte(
                      path_q[0].cover_word, route_stage
                  ) <= range_high)) begin
                child_cover_q <= entry_cover_route;
              end else begin
                child_cover_q <= '0;
              end
              child_leaf_q <= path_q[1].leaf_word[path_q[1].leaf_lane];
              state_q      <= ST_CHILD_WAIT;
            end
          end
        end

        // Cover word of the child that changes parent
        ST_CHILD_READ: begin
          if (seq_ramq_push_valid) begin
            commit_leaf_q  <= child_leaf_q;
            commit_cover_q <= 1'b1;
            child_read_q   <= 1'b1;
            state_q        <= ST_CHILD_WAIT;
          end
        end

        ST_CHILD_WAIT: begin
          if (collapse_check_q && ram_merge_rsp[child_cover_ram].valid && child_cover_match) begin
            present_q <= 1'b1;
          end
          if (collapse_check_q && ram_merge_rsp[child_cover_ram].valid && child_cover_after.valid) begin
            // No collapse, the node is kept
            collapse_check_q <= 1'b0;
            child_read_q     <= 1'b0;
            commit_cover_q   <= 1'b0;
            state_q          <= ((job_q == JOB_PARENT) || build_seq_result.changed) ? ST_STORE : ST_COVERS;
          end else if ((!child_read_q && (child_stage_q == child_pointer.stage)) || ram_merge_rsp[child_cover_ram].valid) begin
            collapse_check_q <= 1'b0;
            child_read_q <= 1'b0;
            store_cmd_q <= '0;
            store_cmd_q.kind <= M6_STORE_COMMIT;
            store_cmd_q.commit.write <= 1'b1;
            store_cmd_q.commit.ram <= (commit_node.stage == L6_STAGE_W'(1)) ? l6_ram_t'(L6_RAM_LF1) : l6_ram_leaf(
                32'(commit_node.stage)
            );
            store_cmd_q.commit.addr <= commit_node.leaf_addr;
            store_cmd_q.commit.data <= L6_RAM_DATA_W'(commit_word);
            store_cmd_q.commit_cover_valid <= commit_cover_q;
            store_cmd_q.commit_cover.write <= 1'b1;
            store_cmd_q.commit_cover.ram <= child_cover_ram;
            store_cmd_q.commit_cover.addr <= child_pointer.addr;
            store_cmd_q.commit_cover.data <= L6_RAM_DATA_W'({
              (child_read_q ? child_rsp_word.path : path_q[0].cover_word.path), child_cover_q
            });
            state_q <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          state_q <= ST_COMMIT_WAIT;
        end

        ST_COMMIT_WAIT: begin
          if (store_seq_done) begin
            state_q <= after_covers_q ? ST_COVERS : ST_FINISH;
          end
        end

        // Covers of the nodes below the route's positions
        ST_COVERS: begin
          covers_run_q <= 1'b1;
          state_q      <= ST_COVERS_WAIT;
        end

        ST_COVERS_WAIT: begin
          if (!cover_seq_busy) begin
            state_q <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (seq_intake_done) begin
            state_q <= ST_IDLE;
          end else if (reloc_pending && ramq_seq_idle && !cover_seq_busy) begin
            state_q <= ST_RELOC;
          end
        end

        ST_RELOC: begin
          state_q <= ST_RELOC_WAIT;
        end

        ST_RELOC_WAIT: begin
          if (reloc_seq_done) begin
            reloc_done_q <= 1'b1;
            state_q      <= ST_FINISH;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

    end
  end

endmodule
