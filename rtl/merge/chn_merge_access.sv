// =============================================================================
// chn_merge_access.sv : node reads, writes and commits
// =============================================================================

module chn_merge_access
  import chn_pkg::*;
  import chn_merge_pkg::*;
  import chn_merge_seq_pkg::*;
(
    // Sequencer
    input  node_state_t seq_access_node,
    output node_view_t  access_seq_view,

    // Request queues and read responses
    output logic     [NUM_RAMS-1:0]                    seq_ramq_push_valid,
    output ram_req_t [NUM_RAMS-1:0]                    seq_ramq_push_req,
    input  logic     [NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_seq_count,
    input  ram_rsp_t [NUM_RAMS-1:0]                    ram_merge_rsp,
    output logic                                       seq_commit_push,

    // Builder
    output logic                                                 seq_build_load_valid,
    output logic          [     BUF_ADDR_W-1:0]                  seq_build_load_addr,
    output logic          [    LEAF_WORD_W-1:0]                  seq_build_load_data,
    input  build_result_t                                        build_seq_result,
    input  logic          [CHUNK_POSITIONS-1:0]                  build_seq_heads_new,
    input  logic          [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_seq_count_before,
    input  logic          [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_seq_sparse_head,
    output logic                                                 seq_build_read_valid,
    output logic          [     BUF_ADDR_W-1:0]                  seq_build_read_addr,
    input  logic                                                 build_seq_read_valid,
    input  logic          [    LEAF_WORD_W-1:0]                  build_seq_read_data
);

  node_state_t node;

  assign node = seq_access_node;

  // ===========================================================================
  // Node geometry
  // ===========================================================================

  ram_e                   leaf_ram;
  ram_e                   chunk_ram;
  ram_e                   cover_ram;
  logic [            2:0] header_words;
  logic [POS_COUNT_W-1:0] old_words;
  logic [POS_COUNT_W-1:0] new_words;
  logic                   new_dense;
  logic [            2:0] new_chunk_words;

  assign leaf_ram        = node.leaf_ram;
  assign chunk_ram       = node.chunk_ram;
  assign cover_ram       = node.cover_ram;

  assign header_words    = (node.level == LEVEL_1) ? 3'd1 : node.dense ? 3'(DENSE_WORDS) : 3'd1;

  assign old_words       = segment_words(node.count);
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
      .segment_base      (node.segment_new),
      .group_word        (group_word),
      .sparse_word       (sparse_word),
      .dense_word        (dense_word)
  );

  // ===========================================================================
  // Queue pushes and transfer handshakes
  // ===========================================================================

  logic                   leaf_space;
  logic                   chunk_space;
  logic                   cover_space;
  logic                   header_rsp;
  logic                   cover_rsp;
  logic                   leaf_rsp;
  logic                   header_push;
  logic                   cover_push;
  logic                   segment_push;
  logic                   walk_push;
  logic                   read_issue;
  logic                   chunk_push;
  logic                   cover_copy_push;
  logic [POS_COUNT_W-1:0] reads_in_flight;

  assign leaf_space = ramq_seq_count[leaf_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign chunk_space = ramq_seq_count[chunk_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign cover_space = ramq_seq_count[cover_ram] < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign header_rsp = (node.level == LEVEL_1) ? ram_merge_rsp[RAM_G1].valid : ram_merge_rsp[chunk_ram].valid;
  assign cover_rsp = (node.level != LEVEL_1) && ram_merge_rsp[cover_ram].valid;
  assign leaf_rsp = ram_merge_rsp[leaf_ram].valid;

  // Loads
  assign header_push  = node.load_header && (node.push_count < POS_COUNT_W'(header_words)) &&
                        ((node.level == LEVEL_1) ? (ramq_seq_count[RAM_G1] < QUEUE_COUNT_W'(QUEUE_DEPTH)) :
                                                  chunk_space);
  assign cover_push = node.load_header && (node.level != LEVEL_1) && !node.cover_done && cover_space;
  assign segment_push = node.load_segment && (node.push_count < old_words) && leaf_space;
  assign walk_push = node.walk_read && (node.push_count == '0) && leaf_space;

  // Writes of a new node
  assign reads_in_flight = node.push_count - node.rsp_count;
  assign read_issue      = node.write && build_seq_result.occupied && (node.push_count < new_words) &&
                           ((POS_COUNT_W'(ramq_seq_count[leaf_ram]) + reads_in_flight) <
                            POS_COUNT_W'(QUEUE_DEPTH));
  assign chunk_push = node.write && (node.level != LEVEL_1) && (node.chunk_count < new_chunk_words) && chunk_space;
  assign cover_copy_push = node.write && (node.level != LEVEL_1) && !node.cover_done && cover_space;

  assign seq_build_read_valid = read_issue;
  assign seq_build_read_addr = BUF_ADDR_W'(node.push_count);
  assign seq_build_load_valid = node.load_segment && leaf_rsp;
  assign seq_build_load_addr = BUF_ADDR_W'(node.rsp_count);
  assign seq_build_load_data = ram_merge_rsp[leaf_ram].rdata[LEAF_WORD_W-1:0];

  assign seq_commit_push = node.commit;

  always_comb begin
    seq_ramq_push_valid = '0;
    seq_ramq_push_req   = '0;

    if (header_push) begin
      if (node.level == LEVEL_1) begin
        seq_ramq_push_valid[RAM_G1]    = 1'b1;
        seq_ramq_push_req[RAM_G1].addr = node.group_addr;
      end else begin
        seq_ramq_push_valid[chunk_ram]    = 1'b1;
        seq_ramq_push_req[chunk_ram].addr = node.addr + POOL_ADDR_W'(node.push_count);
      end
    end
    if (cover_push) begin
      seq_ramq_push_valid[cover_ram]    = 1'b1;
      seq_ramq_push_req[cover_ram].addr = node.addr;
    end
    if (segment_push) begin
      seq_ramq_push_valid[leaf_ram]    = 1'b1;
      seq_ramq_push_req[leaf_ram].addr = node.base + POOL_ADDR_W'(node.push_count);
    end
    if (walk_push) begin
      seq_ramq_push_valid[leaf_ram]    = 1'b1;
      seq_ramq_push_req[leaf_ram].addr = node.walk_addr;
    end

    if (build_seq_read_valid) begin
      seq_ramq_push_valid[leaf_ram]     = 1'b1;
      seq_ramq_push_req[leaf_ram].write = 1'b1;
      seq_ramq_push_req[leaf_ram].addr  = node.segment_new + POOL_ADDR_W'(node.rsp_count);
      seq_ramq_push_req[leaf_ram].wdata = RAM_DATA_W'(build_seq_read_data);
    end
    if (chunk_push) begin
      seq_ramq_push_valid[chunk_ram] = 1'b1;
      seq_ramq_push_req[chunk_ram].write = 1'b1;
      seq_ramq_push_req[chunk_ram].addr = node.chunk_new + POOL_ADDR_W'(node.chunk_count);
      seq_ramq_push_req[chunk_ram].wdata = new_dense ? RAM_DATA_W'(dense_word[node.chunk_count[1:0]]) :
                                                       RAM_DATA_W'(sparse_word);
    end
    if (cover_copy_push) begin
      seq_ramq_push_valid[cover_ram]     = 1'b1;
      seq_ramq_push_req[cover_ram].write = 1'b1;
      seq_ramq_push_req[cover_ram].addr  = node.chunk_new;
      seq_ramq_push_req[cover_ram].wdata = RAM_DATA_W'(node.cover_route);
    end

    if (node.commit) begin
      seq_ramq_push_valid[node.commit_ram]     = 1'b1;
      seq_ramq_push_req[node.commit_ram].write = 1'b1;
      seq_ramq_push_req[node.commit_ram].addr  = node.commit_addr;
      seq_ramq_push_req[node.commit_ram].wdata = node.commit_data;
    end
  end

  // Commit once its queue has drained
  logic [QUEUE_COUNT_W-1:0] commit_count;

  always_comb begin
    commit_count = '0;
    for (int unsigned r = 0; r < NUM_RAMS; r++) begin
      if (node.commit_ram == ram_e'(r)) begin
        commit_count = ramq_seq_count[r];
      end
    end
  end

  // Leaf slot of the pointer in a parent rebuilt around a new chunk
  logic [ CODEWORD_W-1:0] ref_bits;
  logic [POS_COUNT_W-1:0] ref_index;

  assign ref_bits = build_seq_heads_new[{node.position[7:4], 4'b0000}+:CODEWORD_W] &
                    ({CODEWORD_W{1'b1}} >> (4'd15 - node.position[3:0]));

  always_comb begin
    ref_index = build_seq_count_before[node.position[7:4]] - POS_COUNT_W'(1);
    for (int unsigned b = 0; b < CODEWORD_W; b++) begin
      ref_index = ref_index + POS_COUNT_W'(ref_bits[b]);
    end
  end

  logic unused_result_bits;

  assign unused_result_bits = build_seq_result.changed;

  // ===========================================================================
  // View of the node for the sequencer
  // ===========================================================================

  always_comb begin
    access_seq_view = '0;
    access_seq_view.header_words = header_words;
    access_seq_view.old_words = old_words;
    access_seq_view.new_words = new_words;
    access_seq_view.new_chunk_words = new_chunk_words;
    access_seq_view.new_dense = new_dense;
    access_seq_view.header_rsp = header_rsp;
    access_seq_view.cover_rsp = cover_rsp;
    access_seq_view.leaf_rsp = leaf_rsp;
    access_seq_view.header_data     = (node.level == LEVEL_1) ? ram_merge_rsp[RAM_G1].rdata :
                                                                ram_merge_rsp[chunk_ram].rdata;
    access_seq_view.cover_route = route_t'(ram_merge_rsp[cover_ram].rdata[ROUTE_W-1:0]);
    access_seq_view.walk_word = leaf_word_t'(ram_merge_rsp[leaf_ram].rdata[LEAF_WORD_W-1:0]);
    access_seq_view.header_push = header_push;
    access_seq_view.segment_push = segment_push;
    access_seq_view.walk_push = walk_push;
    access_seq_view.read_issue = read_issue;
    access_seq_view.chunk_push = chunk_push;
    access_seq_view.cover_copy_push = cover_copy_push;
    access_seq_view.group_word = group_word;
    access_seq_view.alloc_class     = node.alloc_chunk ?
                                      (new_dense ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE)) :
                                      segment_class(build_seq_result.count);
    access_seq_view.ref_index = ref_index;
    access_seq_view.commit_clear = commit_count == '0;
  end

endmodule
