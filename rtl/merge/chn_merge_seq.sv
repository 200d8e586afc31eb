// =============================================================================
// chn_merge_seq.sv : merge walk, rebuild and commit sequencer
// =============================================================================

module chn_merge_seq
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Delta buffer
    input  logic                           delta_merge_valid,
    input  logic         [DELTA_IDX_W-1:0] delta_merge_idx,
    input  delta_route_t                   delta_merge_route,
    input  logic                           delta_merge_charged,
    output logic                           merge_delta_take,
    output logic                           merge_delta_retire,
    output logic         [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    output logic                           merge_delta_round_start,
    output logic                           merge_delta_long_held,
    input  logic                           delta_merge_round_done,

    // Request queues and read responses
    output logic     [NUM_RAMS-1:0]                    seq_ramq_push_valid,
    output ram_req_t [NUM_RAMS-1:0]                    seq_ramq_push_req,
    input  logic     [NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_seq_count,
    input  ram_rsp_t [NUM_RAMS-1:0]                    ram_merge_rsp,
    input  logic                                       ramq_seq_barrier,
    input  logic                                       ramq_seq_idle,
    output logic                                       seq_commit_push,

    // Allocator
    output logic                          merge_alloc_req_valid,
    input  logic                          alloc_merge_req_ready,
    output alloc_req_t                    merge_alloc_req,
    input  logic                          alloc_merge_rsp_valid,
    input  logic        [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                          alloc_merge_rsp_page,
    input  logic                          alloc_merge_rsp_lent,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                          alloc_merge_quiet,
    output logic                          merge_alloc_free_valid,
    input  logic                          alloc_merge_free_ready,
    output free_req_t                     merge_alloc_free,
    output logic                          merge_alloc_release_valid,
    output logic        [      VRF_W-1:0] merge_alloc_release_vrf,
    output pool_pages_t                   merge_alloc_release_pages,
    output logic        [  NUM_POOLS-1:0] merge_alloc_credit_valid,
    output logic        [      VRF_W-1:0] merge_alloc_credit_vrf,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_credit,

    // Reserve return
    output logic                       seq_reloc_start,
    output reloc_rec_t [NUM_POOLS-1:0] seq_reloc_rec,
    input  logic                       reloc_seq_done,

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

    output logic seq_busy,
    output logic merge_regs_done
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_GROUP_START,
    ST_LOAD_HEADER,
    ST_LOAD_DECODE,
    ST_LOAD_SEGMENT,
    ST_WALK_READ,
    ST_BUILD,
    ST_BUILD_WAIT,
    ST_DECIDE,
    ST_ALLOC,
    ST_ALLOC_WAIT,
    ST_WRITE,
    ST_PARENT,
    ST_BARRIER,
    ST_COMMIT,
    ST_COMMIT_WAIT,
    ST_FREE,
    ST_NEXT,
    ST_DONE,
    ST_QUIET,
    ST_RELOC,
    ST_RELOC_WAIT
  } state_e;

  state_e                                              state_q;
  delta_route_t                                        entry_q;
  logic                                                entry_charged_q;
  pool_pages_t                                         hold_left_q;
  logic         [    DELTA_IDX_W-1:0]                  entry_idx_q;
  logic         [                1:0]                  target_q;
  logic         [     G1_INDEX_W-1:0]                  group_q;
  logic         [     G1_INDEX_W-1:0]                  group_last_q;
  logic                                                entry_long_q;

  // Long entry held across its steps
  logic                                                long_held_q;
  delta_route_t                                        long_entry_q;
  logic                                                long_charged_q;
  pool_pages_t                                         long_hold_q;
  logic         [    DELTA_IDX_W-1:0]                  long_idx_q;
  logic         [     G1_INDEX_W-1:0]                  long_group_q;
  logic         [     G1_INDEX_W-1:0]                  long_last_q;

  // Blocks of the step lent from the merge reserve
  reloc_rec_t   [      NUM_POOLS-1:0]                  reloc_rec_q;
  logic                                                ref_child_q;
  pool_e                                               ref_child_pool_q;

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

  // Transfer counters
  logic         [    POS_COUNT_W-1:0]                  push_count_q;
  logic         [    POS_COUNT_W-1:0]                  rsp_count_q;
  logic         [                2:0]                  chunk_count_q;
  logic                                                cover_done_q;
  logic                                                alloc_chunk_q;
  logic         [    POOL_ADDR_W-1:0]                  segment_new_q;
  logic         [    POOL_ADDR_W-1:0]                  chunk_new_q;

  // Commit and staged frees
  ram_e                                                commit_ram_q;
  logic         [    POOL_ADDR_W-1:0]                  commit_addr_q;
  logic         [     RAM_DATA_W-1:0]                  commit_data_q;
  free_req_t    [     FREE_SLOTS-1:0]                  free_slot_q;
  logic         [                2:0]                  free_count_q;
  logic         [                2:0]                  free_drain_q;

  // ===========================================================================
  // Entry decode and build configurations
  // ===========================================================================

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

  chn_merge_entry u_entry (
      .delta_merge_len(delta_merge_route.len),
      .entry          (entry_q),
      .target_level   (target_q),
      .group_index    (group_q),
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

  assign seq_cover_delete   = entry_q.del;
  assign seq_cover_len      = entry_q.len;
  assign seq_cover_nh       = entry_q.nh;
  assign seq_cover_fallback = target_fallback;
  assign seq_cover_ram      = (target_q == LEVEL_1) ? RAM_COV2 : RAM_COV3;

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
  logic  [                2:0] header_words;
  logic  [    POS_COUNT_W-1:0] old_words;
  logic  [    POS_COUNT_W-1:0] new_words;
  logic                        new_dense;
  logic  [                2:0] new_chunk_words;

  assign leaf_ram = (node_level_q == LEVEL_1) ? RAM_LF1 : (node_level_q == LEVEL_2) ? RAM_LF2 : RAM_LF3;
  assign chunk_ram = (node_level_q == LEVEL_2) ? RAM_C2 : RAM_C3;
  assign cover_ram = (node_level_q == LEVEL_2) ? RAM_COV2 : RAM_COV3;
  assign leaf_pool = (node_level_q == LEVEL_1) ? POOL_LF1 : (node_level_q == LEVEL_2) ? POOL_LF2 : POOL_LF3;
  assign chunk_pool = (node_level_q == LEVEL_2) ? POOL_C2 : POOL_C3;

  assign header_words = (node_level_q == LEVEL_1) ? 3'd1 : node_dense_q ? 3'(DENSE_WORDS) : 3'd1;

  // Old interval heads, leaf count and segment base
  chn_merge_decode u_decode (
      .header_word  (header_q),
      .header_group (node_level_q == LEVEL_1),
      .header_dense (node_dense_q),
      .decoded_heads(decoded_heads),
      .decoded_count(decoded_count),
      .decoded_base (decoded_base),
      .path_position((node_level_q == LEVEL_1) ? position_l1 : position_l2),
      .path_addr    (path_addr),
      .path_lane    (path_lane)
  );

  assign old_words       = segment_words(node_count_q);
  assign new_words       = segment_words(build_seq_result.count);
  assign new_dense       = build_seq_result.count > POS_COUNT_W'(SPARSE_HEADS);
  assign new_chunk_words = new_dense ? 3'(DENSE_WORDS) : 3'd1;

  // New node words
  code_word_t                     group_word;
  sparse_word_t                   sparse_word;
  code_word_t   [DENSE_WORDS-1:0] dense_word;

  chn_merge_format u_format (
      .build_heads_new   (build_seq_heads_new),
      .build_count_before(build_seq_count_before),
      .build_sparse_head (build_seq_sparse_head),
      .build_sparse_count(4'(build_seq_result.count)),
      .segment_base      (segment_new_q),
      .group_word        (group_word),
      .sparse_word       (sparse_word),
      .dense_word        (dense_word)
  );

  // ===========================================================================
  // Queue pushes and transfer handshakes
  // ===========================================================================

  logic                         leaf_space;
  logic                         chunk_space;
  logic                         cover_space;
  logic                         header_rsp;
  logic                         cover_rsp;
  logic                         leaf_rsp;
  logic                         header_push;
  logic                         cover_push;
  logic                         segment_push;
  logic                         walk_push;
  leaf_word_t                   walk_word;
  logic                         read_issue;
  logic                         chunk_push;
  logic                         cover_copy_push;
  logic       [POS_COUNT_W-1:0] reads_in_flight;
  leaf_word_t                   commit_word;
  logic                         alloc_done;
  logic                         build_may_start;

  assign leaf_space = ramq_seq_count[leaf_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign chunk_space = ramq_seq_count[chunk_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign cover_space = ramq_seq_count[cover_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign header_rsp = (node_level_q == LEVEL_1) ? ram_merge_rsp[RAM_G1].valid : ram_merge_rsp[chunk_ram].valid;
  assign cover_rsp = (node_level_q != LEVEL_1) && ram_merge_rsp[cover_ram].valid;
  assign leaf_rsp = ram_merge_rsp[leaf_ram].valid;
  assign walk_word = leaf_word_t'(ram_merge_rsp[leaf_ram].rdata[LEAF_WORD_W-1:0]);

  // Loads
  assign header_push  = (state_q == ST_LOAD_HEADER) && (push_count_q < POS_COUNT_W'(header_words)) &&
                        ((node_level_q == LEVEL_1) ? (ramq_seq_count[RAM_G1] < QUEUE_COUNT_W'(QUEUE_DEPTH)) :
                                                  chunk_space);
  assign cover_push = (state_q == ST_LOAD_HEADER) && (node_level_q != LEVEL_1) && !cover_done_q && cover_space;
  assign segment_push = (state_q == ST_LOAD_SEGMENT) && (push_count_q < old_words) && leaf_space;
  assign walk_push = (state_q == ST_WALK_READ) && (push_count_q == '0) && leaf_space;

  // Writes of a new node
  assign reads_in_flight = push_count_q - rsp_count_q;
  assign read_issue      = (state_q == ST_WRITE) && build_seq_result.occupied && (push_count_q < new_words) &&
                           ((POS_COUNT_W'(ramq_seq_count[leaf_ram]) + reads_in_flight) <
                            POS_COUNT_W'(QUEUE_DEPTH));
  assign chunk_push      = (state_q == ST_WRITE) && (node_level_q != LEVEL_1) &&
                           (chunk_count_q < new_chunk_words) && chunk_space;
  assign cover_copy_push = (state_q == ST_WRITE) && (node_level_q != LEVEL_1) && !cover_done_q && cover_space;

  assign seq_build_read_valid = read_issue;
  assign seq_build_read_addr = BUF_ADDR_W'(push_count_q);
  assign seq_build_load_valid = (state_q == ST_LOAD_SEGMENT) && leaf_rsp;
  assign seq_build_load_addr = BUF_ADDR_W'(rsp_count_q);
  assign seq_build_load_data = ram_merge_rsp[leaf_ram].rdata[LEAF_WORD_W-1:0];

  assign seq_commit_push = state_q == ST_COMMIT;

  always_comb begin
    seq_ramq_push_valid = '0;
    seq_ramq_push_req   = '0;

    if (header_push) begin
      if (node_level_q == LEVEL_1) begin
        seq_ramq_push_valid[RAM_G1]    = 1'b1;
        seq_ramq_push_req[RAM_G1].addr = group_addr;
      end else begin
        seq_ramq_push_valid[chunk_ram]    = 1'b1;
        seq_ramq_push_req[chunk_ram].addr = node_addr_q + POOL_ADDR_W'(push_count_q);
      end
    end
    if (cover_push) begin
      seq_ramq_push_valid[cover_ram]    = 1'b1;
      seq_ramq_push_req[cover_ram].addr = node_addr_q;
    end
    if (segment_push) begin
      seq_ramq_push_valid[leaf_ram]    = 1'b1;
      seq_ramq_push_req[leaf_ram].addr = node_base_q + POOL_ADDR_W'(push_count_q);
    end
    if (walk_push) begin
      seq_ramq_push_valid[leaf_ram]    = 1'b1;
      seq_ramq_push_req[leaf_ram].addr = walk_addr_q;
    end

    if (build_seq_read_valid) begin
      seq_ramq_push_valid[leaf_ram]     = 1'b1;
      seq_ramq_push_req[leaf_ram].write = 1'b1;
      seq_ramq_push_req[leaf_ram].addr  = segment_new_q + POOL_ADDR_W'(rsp_count_q);
      seq_ramq_push_req[leaf_ram].wdata = RAM_DATA_W'(build_seq_read_data);
    end
    if (chunk_push) begin
      seq_ramq_push_valid[chunk_ram] = 1'b1;
      seq_ramq_push_req[chunk_ram].write = 1'b1;
      seq_ramq_push_req[chunk_ram].addr = chunk_new_q + POOL_ADDR_W'(chunk_count_q);
      seq_ramq_push_req[chunk_ram].wdata = new_dense ? RAM_DATA_W'(dense_word[chunk_count_q[1:0]]) :
                                                       RAM_DATA_W'(sparse_word);
    end
    if (cover_copy_push) begin
      seq_ramq_push_valid[cover_ram]     = 1'b1;
      seq_ramq_push_req[cover_ram].write = 1'b1;
      seq_ramq_push_req[cover_ram].addr  = chunk_new_q;
      seq_ramq_push_req[cover_ram].wdata = RAM_DATA_W'(node_cover_q);
    end

    if (state_q == ST_COMMIT) begin
      seq_ramq_push_valid[commit_ram_q]     = 1'b1;
      seq_ramq_push_req[commit_ram_q].write = 1'b1;
      seq_ramq_push_req[commit_ram_q].addr  = commit_addr_q;
      seq_ramq_push_req[commit_ram_q].wdata = commit_data_q;
    end
  end

  // Parent of the node just built, and its pointer leaf word for an in-place commit
  logic                           parent_pointer;
  leaf_word_t                     parent_word;
  logic       [  POOL_ADDR_W-1:0] parent_addr;
  logic       [              1:0] parent_lane;
  logic       [QUEUE_COUNT_W-1:0] commit_count;

  assign parent_pointer = (node_level_q == LEVEL_2) ? path_leaf_q[1].kind[1] : path_leaf_q[2].kind[1];
  assign parent_word = (node_level_q == LEVEL_2) ? path_word_q[1] : path_word_q[2];
  assign parent_addr = (node_level_q == LEVEL_2) ? path_addr_q[1] : path_addr_q[2];
  assign parent_lane = (node_level_q == LEVEL_2) ? path_lane_q[1] : path_lane_q[2];

  always_comb begin
    commit_word              = parent_word;
    commit_word[parent_lane] = up_leaf_q;
  end

  always_comb begin
    commit_count = '0;
    for (int unsigned r = 0; r < NUM_RAMS; r++) begin
      if (commit_ram_q == ram_e'(r)) begin
        commit_count = ramq_seq_count[r];
      end
    end
  end

  // Allocator and frees
  always_comb begin
    merge_alloc_req = '0;
    merge_alloc_req.vrf = entry_q.vrf;
    merge_alloc_req.pool = alloc_chunk_q ? chunk_pool : leaf_pool;
    merge_alloc_req.size_class = alloc_chunk_q ? (new_dense ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE)) :
                                                 segment_class(build_seq_result.count);
    merge_alloc_req.mode = (hold_left_q[merge_alloc_req.pool] != '0) ? ALLOC_HOLD : ALLOC_RESERVE;
  end

  // ===========================================================================
  // Steps of a long entry
  // ===========================================================================

  logic take_long;
  logic resume;
  logic step_more;
  logic step_lent;
  logic step_end;

  // A step ends once its covers have drained and every reserve page is home again
  assign take_long = (delta_merge_route.len != '0) && (delta_merge_route.len < LEN_W'(10));
  assign resume = (state_q == ST_IDLE) && init_done && long_held_q && !delta_merge_valid && delta_merge_round_done;
  assign step_more = (target_q == LEVEL_1) && (group_q != group_last_q);
  assign step_end  = (state_q == ST_DONE) && ramq_seq_idle && !step_lent && (alloc_merge_lent == '0) &&
                     alloc_merge_quiet;

  always_comb begin
    step_lent = 1'b0;
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      step_lent = step_lent || reloc_rec_q[pool].valid;
    end
  end

  assign seq_reloc_start = state_q == ST_RELOC;
  assign seq_reloc_rec   = reloc_rec_q;

  // Leaf slot of the pointer in a parent rebuilt around a new chunk
  logic [     HEAD_W-1:0] ref_position;
  logic [ CODEWORD_W-1:0] ref_bits;
  logic [POS_COUNT_W-1:0] ref_index;

  assign ref_position = (node_level_q == LEVEL_1) ? position_l1 : position_l2;
  assign ref_bits     = build_seq_heads_new[{ref_position[7:4], 4'b0000}+:CODEWORD_W] &
                        ({CODEWORD_W{1'b1}} >> (4'd15 - ref_position[3:0]));

  always_comb begin
    ref_index = build_seq_count_before[ref_position[7:4]] - POS_COUNT_W'(1);
    for (int unsigned b = 0; b < CODEWORD_W; b++) begin
      ref_index = ref_index + POS_COUNT_W'(ref_bits[b]);
    end
  end

  // ===========================================================================
  // Hold refill and release
  // ===========================================================================

  // A page of the VRF that comes back whole during a merge refills the hold it
  // came out of, up to the entry's first hold. Without the refill a long add
  // that keeps replacing page-sized segments would use up its hold while its
  // usage stays flat, and then borrow a reserve page that no copy-back can
  // return. Every step ends only once the allocator is quiet, so all of its
  // page returns land while it is still the target.
  pool_pages_t                 hold_cap;
  pool_pages_t                 long_cap;
  pool_pages_t                 long_room;
  pool_pages_t                 long_moved;
  logic                        credit_run;
  logic                        credit_long;
  logic                        transfer;
  logic        [NUM_POOLS-1:0] run_credit;
  logic        [NUM_POOLS-1:0] long_credit;

  assign hold_cap = hold_pages(entry_q.len);
  assign long_cap = hold_pages(long_entry_q.len);
  assign credit_run = (state_q != ST_IDLE) && entry_charged_q;
  assign credit_long = (state_q != ST_IDLE) && !entry_charged_q && !entry_long_q && long_held_q && long_charged_q &&
      (long_entry_q.vrf == entry_q.vrf);

  // The unused hold of a short add goes to the held long add of its VRF
  assign transfer = merge_delta_retire && entry_charged_q && !entry_long_q && long_held_q && long_charged_q &&
      (long_entry_q.vrf == entry_q.vrf);

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      merge_alloc_credit_valid[pool] = credit_run ? (hold_left_q[pool] < hold_cap[pool]) :
                                       credit_long && (long_hold_q[pool] < long_cap[pool]);
      run_credit[pool] = credit_run && alloc_merge_credit[pool];
      long_credit[pool] = credit_long && alloc_merge_credit[pool];
      long_room[pool] = (long_hold_q[pool] < long_cap[pool]) ? long_cap[pool] - long_hold_q[pool] : '0;
      long_moved[pool] = !transfer ? '0 : (hold_left_q[pool] < long_room[pool]) ? hold_left_q[pool] : long_room[pool];
    end
  end

  assign merge_alloc_credit_vrf = entry_q.vrf;

  // Hold left unused goes back at retirement
  assign merge_alloc_release_valid = merge_delta_retire && entry_charged_q;
  assign merge_alloc_release_vrf = entry_q.vrf;

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      merge_alloc_release_pages[pool] = hold_left_q[pool] - long_moved[pool];
    end
  end

  assign merge_alloc_req_valid = state_q == ST_ALLOC;
  assign alloc_done             = alloc_merge_rsp_valid &&
                                  ((state_q == ST_ALLOC_WAIT) || ((state_q == ST_ALLOC) && alloc_merge_req_ready));
  assign merge_alloc_free_valid = (state_q == ST_FREE) && (free_drain_q != free_count_q);
  assign merge_alloc_free = free_slot_q[free_drain_q];

  assign merge_delta_take = (state_q == ST_IDLE) && init_done && delta_merge_valid;
  assign merge_delta_retire = step_end && !step_more;
  assign merge_delta_retire_idx = entry_idx_q;
  assign merge_delta_round_start = step_end && step_more;
  assign merge_delta_long_held = long_held_q;
  assign merge_regs_done = merge_delta_retire;
  assign seq_busy = state_q != ST_IDLE;

  // A rule build may push a pointer per position, so it waits for room in the cover engine
  assign build_may_start = cover_seq_room || (build_cfg_q.op == BUILD_SET);
  assign seq_build_start = (state_q == ST_BUILD) && build_may_start;
  assign seq_build_cfg = build_cfg_q;
  assign seq_build_heads_old = heads_old_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      entry_q          <= '0;
      entry_charged_q  <= 1'b0;
      hold_left_q      <= '0;
      entry_idx_q      <= '0;
      target_q         <= '0;
      group_q          <= '0;
      group_last_q     <= '0;
      entry_long_q     <= 1'b0;
      long_held_q      <= 1'b0;
      long_entry_q     <= '0;
      long_charged_q   <= 1'b0;
      long_hold_q      <= '0;
      long_idx_q       <= '0;
      long_group_q     <= '0;
      long_last_q      <= '0;
      reloc_rec_q      <= '0;
      ref_child_q      <= 1'b0;
      ref_child_pool_q <= POOL_LF1;
      node_level_q     <= LEVEL_1;
      node_empty_q     <= 1'b0;
      node_addr_q      <= '0;
      node_dense_q     <= 1'b0;
      node_cover_q     <= '0;
      node_base_q      <= '0;
      node_count_q     <= '0;
      build_cfg_q      <= '0;
      heads_old_q      <= '0;
      path_leaf_q      <= '0;
      path_word_q      <= '0;
      path_addr_q      <= '0;
      path_lane_q      <= '0;
      up_leaf_q        <= '0;
      walk_leaf_q      <= '0;
      walk_addr_q      <= '0;
      walk_lane_q      <= '0;
      push_count_q     <= '0;
      rsp_count_q      <= '0;
      chunk_count_q    <= '0;
      cover_done_q     <= 1'b0;
      alloc_chunk_q    <= 1'b0;
      segment_new_q    <= '0;
      chunk_new_q      <= '0;
      commit_ram_q     <= RAM_G1;
      commit_addr_q    <= '0;
      commit_data_q    <= '0;
      free_slot_q      <= '0;
      free_count_q     <= '0;
      free_drain_q     <= '0;
    end else begin
      for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
        hold_left_q[pool] <= hold_left_q[pool] + HOLD_W'(run_credit[pool]);
        long_hold_q[pool] <= long_hold_q[pool] + HOLD_W'(long_credit[pool]) + long_moved[pool];
      end

      case (state_q)

        // Take
        ST_IDLE: begin
          if (merge_delta_take) begin
            entry_q <= delta_merge_route;
            entry_charged_q <= delta_merge_charged;
            hold_left_q <= delta_merge_charged ? hold_pages(delta_merge_route.len) : '0;
            entry_idx_q <= delta_merge_idx;
            entry_long_q <= take_long;
            if (take_long) begin
              long_held_q <= 1'b1;
            end
            target_q <= entry_level;
            group_q <= delta_merge_route.prefix[31:22];
            group_last_q <= delta_merge_route.prefix[31:22] |
                            G1_INDEX_W'((11'd1 << (LEN_W'(10) - delta_merge_route.len)) - 11'd1);
            if (delta_merge_route.len >= LEN_W'(10)) begin
              group_last_q <= delta_merge_route.prefix[31:22];
            end
            if (entry_level == LEVEL_DEF) begin
              commit_ram_q <= RAM_DEF;
              commit_addr_q <= POOL_ADDR_W'(delta_merge_route.vrf);
              commit_data_q <= delta_merge_route.del ? RAM_DATA_W'(delta_merge_route.fallback) :
                               RAM_DATA_W'({1'b1, LEN_W'(0), delta_merge_route.nh});
              state_q <= ST_BARRIER;
            end else begin
              state_q <= ST_GROUP_START;
            end
          end else if (resume) begin
            // Resume at the next group, read again from the RAMs
            entry_q         <= long_entry_q;
            entry_charged_q <= long_charged_q;
            hold_left_q     <= long_hold_q;
            entry_idx_q     <= long_idx_q;
            entry_long_q    <= 1'b1;
            target_q        <= LEVEL_1;
            group_q         <= long_group_q;
            group_last_q    <= long_last_q;
            state_q         <= ST_GROUP_START;
          end
        end

        ST_GROUP_START: begin
          node_level_q <= LEVEL_1;
          node_empty_q <= 1'b0;
          build_cfg_q  <= (target_q == LEVEL_1) ? cfg_rule : cfg_walk1;
          push_count_q <= '0;
          rsp_count_q  <= '0;
          state_q      <= ST_LOAD_HEADER;
        end

        // Node load, header words then leaf segment
        ST_LOAD_HEADER: begin
          if (header_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (cover_rsp) begin
            node_cover_q <= route_t'(ram_merge_rsp[cover_ram].rdata[ROUTE_W-1:0]);
            cover_done_q <= 1'b1;
          end
          if (header_rsp) begin
            header_q[rsp_count_q[1:0]] <= (node_level_q == LEVEL_1) ? ram_merge_rsp[RAM_G1].rdata :
                                                                   ram_merge_rsp[chunk_ram].rdata;
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if ((rsp_count_q == POS_COUNT_W'(header_words)) && ((node_level_q == LEVEL_1) || cover_done_q)) begin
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
          if (walk_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (leaf_rsp) begin
            walk_leaf_q <= walk_word[walk_lane_q];
            if (node_level_q == LEVEL_1) begin
              path_leaf_q[1] <= walk_word[walk_lane_q];
              path_word_q[1] <= walk_word;
              path_addr_q[1] <= walk_addr_q;
              path_lane_q[1] <= walk_lane_q;
            end else begin
              path_leaf_q[2] <= walk_word[walk_lane_q];
              path_word_q[2] <= walk_word;
              path_addr_q[2] <= walk_addr_q;
              path_lane_q[2] <= walk_lane_q;
            end
            state_q <= ST_DECIDE;
          end
        end

        ST_LOAD_SEGMENT: begin
          if (segment_push) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (leaf_rsp) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (rsp_count_q == old_words) begin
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
          push_count_q  <= '0;
          rsp_count_q   <= '0;
          chunk_count_q <= '0;
          cover_done_q  <= 1'b0;
          alloc_chunk_q <= 1'b0;

          if (build_cfg_q.op == BUILD_WALK) begin
            if (walk_leaf_q.kind[1]) begin
              // Descend into the existing chunk
              node_level_q <= node_level_q + 1'b1;
              node_empty_q <= 1'b0;
              node_addr_q  <= POOL_ADDR_W'(walk_leaf_q.data);
              node_dense_q <= walk_leaf_q.kind == LEAF_DENSE_PTR;
              build_cfg_q  <= (target_q == node_level_q + 1'b1) ? cfg_rule : cfg_walk2;
              state_q      <= ST_LOAD_HEADER;
            end else if (entry_q.del) begin
              state_q <= ST_DONE;
            end else begin
              // Create below a route or empty leaf, both levels at once if needed
              node_level_q <= target_q;
              node_empty_q <= 1'b1;
              node_dense_q <= 1'b0;
              node_cover_q <= ((target_q == LEVEL_3) && (node_level_q == LEVEL_1)) ? '0 : leaf_route(walk_leaf_q);
              node_count_q <= POS_COUNT_W'(1);
              heads_old_q <= CHUNK_POSITIONS'(1);
              build_cfg_q <= cfg_rule;
              build_cfg_q.empty_node <= 1'b1;
              path_leaf_q[2] <= (node_level_q == LEVEL_1) ? '0 : walk_leaf_q;
              state_q <= ST_BUILD;
            end
          end else if (node_level_q == LEVEL_1) begin
            if (!build_seq_result.changed) begin
              state_q <= ST_NEXT;
            end else begin
              if (node_base_q != '0) begin
                free_slot_q[free_count_q] <= '{
                    vrf: entry_q.vrf,
                    pool: POOL_LF1,
                    size_class: segment_class(node_count_q),
                    addr: node_base_q
                };
                free_count_q <= free_count_q + 1'b1;
              end
              if (build_seq_result.occupied) begin
                state_q <= ST_ALLOC;
              end else begin
                segment_new_q <= '0;
                state_q       <= ST_WRITE;
              end
            end
          end else begin
            if (!build_seq_result.changed) begin
              state_q <= ST_DONE;
            end else begin
              if (!node_empty_q) begin
                free_slot_q[free_count_q] <= '{
                    vrf: entry_q.vrf,
                    pool: chunk_pool,
                    size_class: node_dense_q ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE),
                    addr: node_addr_q
                };
                free_slot_q[free_count_q+1'b1] <= '{
                    vrf: entry_q.vrf,
                    pool: leaf_pool,
                    size_class: segment_class(node_count_q),
                    addr: node_base_q
                };
                free_count_q <= free_count_q + 3'd2;
              end
              if (build_seq_result.occupied) begin
                state_q <= ST_ALLOC;
              end else begin
                // Chunk removal, the parent takes the cover
                up_leaf_q <= route_leaf(node_cover_q);
                state_q   <= ST_PARENT;
              end
            end
          end
        end

        // Blocks for the new node
        ST_ALLOC, ST_ALLOC_WAIT: begin
          if ((state_q == ST_ALLOC) && alloc_merge_req_ready) begin
            state_q <= ST_ALLOC_WAIT;
          end
          if (alloc_done) begin
            if (alloc_merge_rsp_page) begin
              hold_left_q[merge_alloc_req.pool] <= hold_left_q[merge_alloc_req.pool] - 1'b1 +
                                                   HOLD_W'(run_credit[merge_alloc_req.pool]);
            end

            // Lent block and its referrer, as far as known now
            if (!reloc_rec_q[merge_alloc_req.pool].valid) begin
              reloc_rec_q[merge_alloc_req.pool] <= '{
                  valid: alloc_merge_rsp_lent,
                  pool: merge_alloc_req.pool,
                  addr: alloc_merge_rsp_addr,
                  size_class: merge_alloc_req.size_class,
                  words: alloc_chunk_q ? POS_COUNT_W'(new_chunk_words) : new_words,
                  ref_ram:
                  alloc_chunk_q
                  ?
                  ((node_level_q == LEVEL_2) ? RAM_LF1 : RAM_LF2)
                  : (
                  (node_level_q == LEVEL_1) ? RAM_G1 : chunk_ram
                  ),
                  ref_addr: (!alloc_chunk_q && (node_level_q == LEVEL_1)) ? group_addr : '0,
                  ref_lane: '0,
                  ref_dense: new_dense
              };
            end
            if (alloc_chunk_q && reloc_rec_q[leaf_pool].valid) begin
              reloc_rec_q[leaf_pool].ref_addr <= alloc_merge_rsp_addr;
            end
            if (alloc_chunk_q) begin
              chunk_new_q <= alloc_merge_rsp_addr;
              state_q     <= ST_WRITE;
            end else begin
              segment_new_q <= alloc_merge_rsp_addr;
              if (node_level_q == LEVEL_1) begin
                state_q <= ST_WRITE;
              end else begin
                alloc_chunk_q <= 1'b1;
                state_q       <= ST_ALLOC;
              end
            end
          end
        end

        ST_WRITE: begin
          if (read_issue) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (build_seq_read_valid) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (chunk_push) begin
            chunk_count_q <= chunk_count_q + 1'b1;
          end
          if (cover_copy_push) begin
            cover_done_q <= 1'b1;
          end
          if (node_level_q == LEVEL_1) begin
            if (!build_seq_result.occupied || (rsp_count_q == new_words)) begin
              commit_ram_q  <= RAM_G1;
              commit_addr_q <= group_addr;
              commit_data_q <= RAM_DATA_W'(group_word);
              state_q       <= ST_BARRIER;
            end
          end else if ((rsp_count_q == new_words) && (chunk_count_q == new_chunk_words) && cover_done_q) begin
            up_leaf_q.kind <= new_dense ? LEAF_DENSE_PTR : LEAF_SPARSE_PTR;
            up_leaf_q.data <= PTR_W'(chunk_new_q);
            state_q        <= ST_PARENT;
          end

          // A lent chunk whose parent was rebuilt is referred to from the parent's new segment
          if (ref_child_q) begin
            reloc_rec_q[ref_child_pool_q].ref_addr <= segment_new_q + POOL_ADDR_W'(ref_index >> 2);
            reloc_rec_q[ref_child_pool_q].ref_lane <= ref_index[1:0];
            ref_child_q                            <= 1'b0;
          end
        end

        // Link the new node into its parent
        ST_PARENT: begin
          push_count_q <= '0;
          rsp_count_q  <= '0;
          cover_done_q <= 1'b0;
          if (up_leaf_q.kind[1] && reloc_rec_q[chunk_pool].valid) begin
            reloc_rec_q[chunk_pool].ref_addr <= parent_addr;
            reloc_rec_q[chunk_pool].ref_lane <= parent_lane;
            ref_child_q                      <= !parent_pointer;
            ref_child_pool_q                 <= chunk_pool;
          end
          if (parent_pointer && up_leaf_q.kind[1]) begin
            commit_ram_q  <= (node_level_q == LEVEL_2) ? RAM_LF1 : RAM_LF2;
            commit_addr_q <= parent_addr;
            commit_data_q <= RAM_DATA_W'(commit_word);
            state_q       <= ST_BARRIER;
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

        // Commit once every write it exposes has left its queue
        ST_BARRIER: begin
          if (ramq_seq_barrier) begin
            state_q <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          state_q <= ST_COMMIT_WAIT;
        end

        ST_COMMIT_WAIT: begin
          if (commit_count == '0) begin
            free_drain_q <= '0;
            state_q      <= ST_FREE;
          end
        end

        ST_FREE: begin
          if (merge_alloc_free_valid && alloc_merge_free_ready) begin
            free_drain_q <= free_drain_q + 1'b1;
          end
          if (free_drain_q == free_count_q) begin
            free_count_q <= '0;
            free_drain_q <= '0;
            state_q      <= ST_NEXT;
          end
        end

        ST_NEXT: begin
          state_q <= ST_DONE;
        end

        // End of a step: covers drained, then the reserve back, then retire or suspend
        ST_DONE: begin
          if (ramq_seq_idle && step_lent) begin
            state_q <= ST_QUIET;
          end else if (step_end) begin
            if (step_more) begin
              long_entry_q   <= entry_q;
              long_charged_q <= entry_charged_q;
              long_hold_q    <= hold_left_q;
              long_idx_q     <= entry_idx_q;
              long_group_q   <= group_q + 1'b1;
              long_last_q    <= group_last_q;
            end else if (entry_long_q) begin
              long_held_q <= 1'b0;
            end
            state_q <= ST_IDLE;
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
            reloc_rec_q <= '0;
            state_q     <= ST_DONE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
