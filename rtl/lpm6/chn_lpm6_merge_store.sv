// =============================================================================
// chn_lpm6_merge_store.sv : node write, commit and free
// =============================================================================

module chn_lpm6_merge_store
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic                                                    seq_store_start,
    input  logic                                                    seq_store_step,
    input  m6_store_cmd_t                                           seq_store_cmd,
    input  logic             [                1:0]                  seq_store_free_push,
    input  l6_free_req_t     [                1:0]                  seq_store_free,
    output logic                                                    store_seq_done,
    output l6_leaf_t                                                store_seq_pointer,
    output code_word_t                                              store_seq_group_word,
    output m6_reloc_t                                               store_seq_reloc,
    // verilator lint_off UNUSEDSIGNAL
    input  m6_build_result_t                                        build_store_result,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [CHUNK_POSITIONS-1:0]                  build_store_heads_new,
    input  logic             [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_store_count_before,
    input  logic             [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_store_sparse_head,
    output logic                                                    store_build_read_valid,
    output logic             [     BUF_ADDR_W-1:0]                  store_build_read_addr,
    input  logic                                                    build_store_read_valid,
    input  logic             [ M6_LEAF_WORD_W-1:0]                  build_store_read_data,

    // Request queues
    output logic       [            1:0]                       store_ramq_push_valid,
    output m6_access_t [            1:0]                       store_ramq_push,
    input  logic       [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_store_count,
    input  logic                                               ramq_store_idle,
    input  logic                                               token_store_quiet,
    input  logic                                               token_store_commit_ok,

    // Allocator
    output logic                           merge_alloc_req_valid,
    input  logic                           alloc_merge_req_ready,
    output l6_pool_t                       store_alloc_pool,
    output logic         [    CLASS_W-1:0] store_alloc_class,
    input  logic                           alloc_merge_rsp_valid,
    input  logic         [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                           alloc_merge_rsp_lent,
    output logic                           merge_alloc_free_valid,
    input  logic                           alloc_merge_free_ready,
    output l6_free_req_t                   merge_alloc_free
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ALLOC_SEGMENT,
    ST_WAIT_SEGMENT,
    ST_ALLOC_CHUNK,
    ST_WAIT_CHUNK,
    ST_WRITE_SEGMENT,
    ST_WRITE_CHUNK,
    ST_WRITE_COVER,
    ST_BARRIER,
    ST_DRAIN,
    ST_FREE,
    ST_DONE
  } state_e;

  state_e                          state_q;
  m6_store_cmd_t                   cmd;
  logic          [POOL_ADDR_W-1:0] segment_new_q;
  logic          [POOL_ADDR_W-1:0] chunk_new_q;
  logic                            segment_lent_q;
  logic                            chunk_lent_q;
  logic          [POS_COUNT_W-1:0] issue_count_q;
  logic          [POS_COUNT_W-1:0] push_count_q;
  logic          [            1:0] inflight_q;
  logic          [            2:0] chunk_count_q;
  l6_free_req_t  [ FREE_SLOTS-1:0] free_slot_q;
  logic          [            3:0] free_count_q;
  logic          [            3:0] free_drain_q;

  assign cmd = seq_store_cmd;

  // ===========================================================================
  // New node geometry and words
  // ===========================================================================

  logic                           new_dense;
  logic         [POS_COUNT_W-1:0] new_words;
  logic         [            2:0] new_chunk_words;
  l6_ram_t                        leaf_ram;
  l6_ram_t                        chunk_ram;
  l6_ram_t                        cover_ram;
  code_word_t                     group_word;
  sparse_word_t                   sparse_word;
  code_word_t   [DENSE_WORDS-1:0] dense_word;

  assign new_dense       = build_store_result.count > POS_COUNT_W'(SPARSE_HEADS);
  assign new_words       = segment_words(build_store_result.count);
  assign new_chunk_words = new_dense ? 3'd4 : 3'd1;
  // RAM numbers and write addresses are registered, off the queue push path
  l6_ram_t                   leaf_ram_q;
  l6_ram_t                   chunk_ram_q;
  l6_ram_t                   cover_ram_q;
  logic    [POOL_ADDR_W-1:0] segment_write_q;
  logic    [POOL_ADDR_W-1:0] chunk_write_q;

  assign leaf_ram  = leaf_ram_q;
  assign chunk_ram = chunk_ram_q;
  assign cover_ram = cover_ram_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_ram_q  <= '0;
      chunk_ram_q <= '0;
      cover_ram_q <= '0;
    end else if ((state_q == ST_IDLE) && seq_store_start) begin
      leaf_ram_q  <= (cmd.kind == M6_STORE_GROUP) ? l6_ram_t'(L6_RAM_LF1) : m6_ram_leaf(cmd.stage);
      chunk_ram_q <= m6_ram_header(cmd.stage);
      cover_ram_q <= m6_ram_cover(cmd.stage);
    end
  end

  chn_merge_format u_format (
      .build_heads_new   (build_store_heads_new),
      .build_count_before(build_store_count_before),
      .build_sparse_head (build_store_sparse_head),
      .build_sparse_count(build_store_result.count[3:0]),
      .segment_base      (segment_new_q),
      .group_word        (group_word),
      .sparse_word       (sparse_word),
      .dense_word        (dense_word)
  );

  assign store_seq_group_word = group_word;
  assign store_seq_pointer    = m6_pointer_leaf(cmd.stage, chunk_new_q, new_dense);

  // Blocks of the last node, for the return of a lent reserve page
  always_comb begin
    store_seq_reloc               = '0;
    store_seq_reloc.group         = cmd.kind == M6_STORE_GROUP;
    store_seq_reloc.stage         = cmd.stage;
    store_seq_reloc.dense         = new_dense;
    store_seq_reloc.words         = new_words;
    store_seq_reloc.segment_class = segment_class(build_store_result.count);
    store_seq_reloc.segment_lent  = segment_lent_q;
    store_seq_reloc.segment_addr  = segment_new_q;
    store_seq_reloc.chunk_lent    = chunk_lent_q;
    store_seq_reloc.chunk_addr    = chunk_new_q;
  end

  // ===========================================================================
  // Allocator and queue handshakes
  // ===========================================================================

  logic alloc_done;
  logic segment_room;
  logic segment_issue;
  logic segment_push;

  assign merge_alloc_req_valid = (state_q == ST_ALLOC_SEGMENT) || (state_q == ST_ALLOC_CHUNK);
  assign store_alloc_pool = (state_q == ST_ALLOC_CHUNK) || (state_q == ST_WAIT_CHUNK) ? m6_pool_chunk(
      cmd.stage
  ) : (cmd.kind == M6_STORE_GROUP) ? l6_pool_t'(L6_POOL_LF1) : m6_pool_leaf(
      cmd.stage
  );
  assign store_alloc_class = ((state_q == ST_ALLOC_CHUNK) || (state_q == ST_WAIT_CHUNK)) ?
                             (new_dense ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE)) :
                             segment_class(
      build_store_result.count
  );
  assign alloc_done = alloc_merge_rsp_valid && ((state_q == ST_WAIT_SEGMENT) || (state_q == ST_WAIT_CHUNK) ||
                                                (merge_alloc_req_valid && alloc_merge_req_ready));

  // Reads of the new buffer are issued only while their writes will find room
  assign segment_room = (32'(ramq_store_count[leaf_ram]) + 32'(inflight_q)) < M6_QUEUE_DEPTH;
  assign segment_issue = (state_q == ST_WRITE_SEGMENT) && (issue_count_q != new_words) && segment_room;
  assign segment_push = build_store_read_valid;

  assign store_build_read_valid = segment_issue;
  assign store_build_read_addr = BUF_ADDR_W'(issue_count_q);

  assign merge_alloc_free_valid = (state_q == ST_FREE) && (free_drain_q != free_count_q);
  assign merge_alloc_free = free_slot_q[free_drain_q[2:0]];

  always_comb begin
    store_ramq_push_valid = '0;
    store_ramq_push       = '0;

    if (segment_push) begin
      store_ramq_push_valid[0] = 1'b1;
      store_ramq_push[0] = '{
          write: 1'b1,
          ram: leaf_ram,
          addr: segment_write_q,
          data: L6_RAM_DATA_W'(build_store_read_data)
      };
    end

    if ((state_q == ST_WRITE_CHUNK) && (ramq_store_count[chunk_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH))) begin
      store_ramq_push_valid[0] = 1'b1;
      store_ramq_push[0] = '{
          write: 1'b1,
          ram: chunk_ram,
          addr: chunk_write_q,
          data: new_dense ? L6_RAM_DATA_W'(dense_word[chunk_count_q[1:0]]) : L6_RAM_DATA_W'(sparse_word)
      };
    end

    if ((state_q == ST_WRITE_COVER) && (ramq_store_count[cover_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH))) begin
      store_ramq_push_valid[0] = 1'b1;
      store_ramq_push[0] = '{write: 1'b1, ram: cover_ram, addr: chunk_new_q, data: L6_RAM_DATA_W'(cmd.cover_word)};
    end

    // A commit and the cover of a node that changes parent leave together, so
    // one token carries both
    if ((state_q == ST_BARRIER) && ramq_store_idle && token_store_commit_ok &&
        (!cmd.commit_cover_valid || token_store_quiet)) begin
      store_ramq_push_valid[0] = 1'b1;
      store_ramq_push[0]       = cmd.commit;
      store_ramq_push_valid[1] = cmd.commit_cover_valid;
      store_ramq_push[1]       = cmd.commit_cover;
    end
  end

  assign store_seq_done = state_q == ST_DONE;

  // Watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic commit_push;
  // verilator lint_on UNUSEDSIGNAL

  assign commit_push = (state_q == ST_BARRIER) && store_ramq_push_valid[0];

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      segment_new_q   <= '0;
      chunk_new_q     <= '0;
      segment_write_q <= '0;
      chunk_write_q   <= '0;
      segment_lent_q  <= 1'b0;
      chunk_lent_q    <= 1'b0;
      issue_count_q   <= '0;
      push_count_q    <= '0;
      inflight_q      <= '0;
      chunk_count_q   <= '0;
      free_slot_q     <= '0;
      free_count_q    <= '0;
      free_drain_q    <= '0;
    end else begin
      if (seq_store_step) begin
        segment_lent_q <= 1'b0;
        chunk_lent_q   <= 1'b0;
      end
      if (seq_store_free_push[0]) begin
        free_slot_q[free_count_q[2:0]] <= seq_store_free[0];
      end
      if (seq_store_free_push[1]) begin
        free_slot_q[free_count_q[2:0]+3'd1] <= seq_store_free[1];
      end
      if (seq_store_free_push != '0) begin
        free_count_q <= free_count_q + (seq_store_free_push[1] ? 4'd2 : 4'd1);
      end

      case (state_q)

        ST_IDLE: begin
          issue_count_q <= '0;
          push_count_q  <= '0;
          inflight_q    <= '0;
          chunk_count_q <= '0;
          if (seq_store_start) begin
            if (cmd.kind == M6_STORE_COMMIT) begin
              state_q <= ST_BARRIER;
            end else if ((cmd.kind == M6_STORE_GROUP) && !build_store_result.occupied) begin
              // An all-empty group shares LF1 word 0
              segment_new_q <= '0;
              state_q       <= ST_DONE;
            end else begin
              state_q <= ST_ALLOC_SEGMENT;
            end
          end
        end

        // Blocks of the new node
        ST_ALLOC_SEGMENT, ST_WAIT_SEGMENT: begin
          if ((state_q == ST_ALLOC_SEGMENT) && alloc_merge_req_ready) begin
            state_q <= ST_WAIT_SEGMENT;
          end
          if (alloc_done) begin
            segment_new_q   <= alloc_merge_rsp_addr;
            segment_write_q <= alloc_merge_rsp_addr;
            segment_lent_q  <= alloc_merge_rsp_lent;
            state_q         <= (cmd.kind == M6_STORE_GROUP) ? ST_WRITE_SEGMENT : ST_ALLOC_CHUNK;
          end
        end

        ST_ALLOC_CHUNK, ST_WAIT_CHUNK: begin
          if ((state_q == ST_ALLOC_CHUNK) && alloc_merge_req_ready) begin
            state_q <= ST_WAIT_CHUNK;
          end
          if (alloc_done) begin
            chunk_new_q   <= alloc_merge_rsp_addr;
            chunk_write_q <= alloc_merge_rsp_addr;
            chunk_lent_q  <= alloc_merge_rsp_lent;
            state_q       <= ST_WRITE_SEGMENT;
          end
        end

        // Leaf segment from the new buffer
        ST_WRITE_SEGMENT: begin
          if (segment_issue) begin
            issue_count_q <= issue_count_q + 1'b1;
          end
          if (segment_push) begin
            push_count_q    <= push_count_q + 1'b1;
            segment_write_q <= segment_write_q + 1'b1;
          end
          inflight_q <= inflight_q + 2'(segment_issue) - 2'(segment_push);
          if ((push_count_q + POS_COUNT_W'(segment_push)) == new_words) begin
            state_q <= (cmd.kind == M6_STORE_GROUP) ? ST_DONE : ST_WRITE_CHUNK;
          end
        end

        ST_WRITE_CHUNK: begin
          if (store_ramq_push_valid[0]) begin
            chunk_count_q <= chunk_count_q + 1'b1;
            chunk_write_q <= chunk_write_q + 1'b1;
            if ((chunk_count_q + 1'b1) == new_chunk_words) begin
              state_q <= ST_WRITE_COVER;
            end
          end
        end

        ST_WRITE_COVER: begin
          if (store_ramq_push_valid[0]) begin
            state_q <= ST_DONE;
          end
        end

        // Commit once every write it exposes has left its queue
        ST_BARRIER: begin
          if (store_ramq_push_valid[0]) begin
            state_q <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (ramq_store_idle) begin
            free_drain_q <= '0;
            state_q      <= ST_FREE;
          end
        end

        // Replaced blocks go to reclaim once the commit has been performed
        ST_FREE: begin
          if (merge_alloc_free_valid && alloc_merge_free_ready) begin
            free_drain_q <= free_drain_q + 1'b1;
          end
          if (free_drain_q == free_count_q) begin
            free_count_q <= '0;
            free_drain_q <= '0;
            state_q      <= ST_DONE;
          end
        end

        ST_DONE: begin
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
