// =============================================================================
// chn_merge_reloc.sv : copy-back of blocks lent from the merge reserve
// =============================================================================

module chn_merge_reloc
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start and finish
    input  logic                       reloc_start,
    input  reloc_rec_t [NUM_POOLS-1:0] reloc_rec,
    input  logic       [    VRF_W-1:0] reloc_vrf,
    input  logic       [NUM_POOLS-1:0] alloc_merge_lent,
    output logic                       reloc_done,

    // Trie RAM request queues
    output logic     [NUM_RAMS-1:0]                    reloc_ramq_push_valid,
    output ram_req_t [NUM_RAMS-1:0]                    reloc_ramq_push_req,
    input  logic     [NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_seq_count,
    input  ram_rsp_t [NUM_RAMS-1:0]                    ram_merge_rsp,
    input  logic                                       ramq_seq_barrier,
    input  logic                                       ramq_seq_idle,
    output logic                                       reloc_commit_push,

    // Allocator
    output logic                         reloc_alloc_req_valid,
    input  logic                         alloc_merge_req_ready,
    output alloc_req_t                   reloc_alloc_req,
    input  logic                         alloc_merge_rsp_valid,
    input  logic       [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                         reloc_alloc_free_valid,
    input  logic                         alloc_merge_free_ready,
    output free_req_t                    reloc_alloc_free,

    output logic reloc_busy
);

  localparam int unsigned ORDER_W = 3;

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SELECT,
    ST_LOCATE,
    ST_ALLOC,
    ST_ALLOC_WAIT,
    ST_COPY,
    ST_BARRIER,
    ST_REF_READ,
    ST_REF_WAIT,
    ST_COMMIT,
    ST_COMMIT_WAIT,
    ST_FREE,
    ST_DONE
  } state_e;

  state_e                                        state_q;
  logic       [    ORDER_W-1:0]                  order_q;
  // The valid bit was read at selection
  // verilator lint_off UNUSEDSIGNAL
  reloc_rec_t                                    rec_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [POOL_ADDR_W-1:0]                  new_addr_q;
  logic       [POOL_ADDR_W-1:0]                  delta_q;

  // Block copy
  ram_e                                          copy_ram_q;
  logic                                          copy_cover_q;
  logic       [POS_COUNT_W-1:0]                  copy_words_q;
  logic       [POS_COUNT_W-1:0]                  push_count_q;
  logic       [POS_COUNT_W-1:0]                  rsp_count_q;

  // Referrer rewrite
  logic       [POOL_ADDR_W-1:0]                  ref_addr_q;
  logic       [            2:0]                  ref_count_q;
  logic       [ RAM_DATA_W-1:0]                  commit_data_q;

  // Level-1 and level-2 segments already moved in this run
  logic       [            1:0]                  moved_q;
  logic       [            1:0][POOL_ADDR_W-1:0] moved_addr_q;

  // ===========================================================================
  // Record of the pool in turn
  // ===========================================================================

  reloc_rec_t                                    order_rec;
  logic                                          order_lent;
  logic                                          order_relocate;
  logic                                          chunk_pool;
  ram_e                                          block_ram;
  ram_e                                          cover_ram;
  logic       [            2:0]                  ref_words;

  // Leaf pools go first, so a chunk is copied after its own words were relocated
  always_comb begin
    case (order_q)
      3'd0: begin
        order_rec  = reloc_rec[POOL_LF1];
        order_lent = alloc_merge_lent[POOL_LF1];
      end
      3'd1: begin
        order_rec  = reloc_rec[POOL_LF2];
        order_lent = alloc_merge_lent[POOL_LF2];
      end
      3'd2: begin
        order_rec  = reloc_rec[POOL_LF3];
        order_lent = alloc_merge_lent[POOL_LF3];
      end
      3'd3: begin
        order_rec  = reloc_rec[POOL_C2];
        order_lent = alloc_merge_lent[POOL_C2];
      end
      default: begin
        order_rec  = reloc_rec[POOL_C3];
        order_lent = alloc_merge_lent[POOL_C3];
      end
    endcase
  end

  assign order_relocate = order_rec.valid && order_lent;

  assign chunk_pool = (rec_q.pool == POOL_C2) || (rec_q.pool == POOL_C3);
  assign cover_ram = (rec_q.pool == POOL_C2) ? RAM_COV2 : RAM_COV3;

  always_comb begin
    case (rec_q.pool)
      POOL_LF1: block_ram = RAM_LF1;
      POOL_C2:  block_ram = RAM_C2;
      POOL_LF2: block_ram = RAM_LF2;
      POOL_C3:  block_ram = RAM_C3;
      default:  block_ram = RAM_LF3;
    endcase
  end

  assign ref_words = (!chunk_pool && (rec_q.pool != POOL_LF1) && rec_q.ref_dense) ? 3'(DENSE_WORDS) : 3'd1;

  // Parent leaf word of a chunk, followed into a segment moved earlier in this run
  logic                   parent_level2;
  logic [POOL_ADDR_W-1:0] parent_base;
  logic [POS_COUNT_W-1:0] parent_words;
  logic                   parent_moved;
  logic [POOL_ADDR_W-1:0] parent_offset;
  logic [POOL_ADDR_W-1:0] ref_addr;

  assign parent_level2 = rec_q.ref_ram == RAM_LF2;
  assign parent_base = parent_level2 ? reloc_rec[POOL_LF2].addr : reloc_rec[POOL_LF1].addr;
  assign parent_words = parent_level2 ? reloc_rec[POOL_LF2].words : reloc_rec[POOL_LF1].words;
  assign parent_offset = rec_q.ref_addr - parent_base;
  assign parent_moved  = chunk_pool && moved_q[parent_level2] && (rec_q.ref_addr >= parent_base) &&
                         (parent_offset < POOL_ADDR_W'(parent_words));
  assign ref_addr = parent_moved ? moved_addr_q[parent_level2] + parent_offset : rec_q.ref_addr;

  // Queues and responses of the copied RAM and the referrer's RAM
  logic     [QUEUE_COUNT_W-1:0] copy_queue_count;
  ram_rsp_t                     copy_rsp_word;
  logic     [QUEUE_COUNT_W-1:0] ref_queue_count;
  ram_rsp_t                     ref_rsp_word;

  always_comb begin
    copy_queue_count = '0;
    copy_rsp_word    = '0;
    ref_queue_count  = '0;
    ref_rsp_word     = '0;
    for (int unsigned r = 0; r < NUM_RAMS; r++) begin
      if (copy_ram_q == ram_e'(r)) begin
        copy_queue_count = ramq_seq_count[r];
        copy_rsp_word    = ram_merge_rsp[r];
      end
      if (rec_q.ref_ram == ram_e'(r)) begin
        ref_queue_count = ramq_seq_count[r];
        ref_rsp_word    = ram_merge_rsp[r];
      end
    end
  end

  // ===========================================================================
  // Referrer word with the new block address
  // ===========================================================================

  logic         [RAM_DATA_W-1:0] ref_rdata;
  code_word_t                    ref_code;
  sparse_word_t                  ref_sparse;
  leaf_word_t                    ref_leaves;
  logic         [RAM_DATA_W-1:0] ref_new;

  assign ref_rdata  = ref_rsp_word.rdata;
  assign ref_code   = code_word_t'(ref_rdata);
  assign ref_sparse = sparse_word_t'(ref_rdata);
  assign ref_leaves = leaf_word_t'(ref_rdata[LEAF_WORD_W-1:0]);

  always_comb begin
    code_word_t   code_new;
    sparse_word_t sparse_new;
    leaf_word_t   leaves_new;
    code_new   = ref_code;
    sparse_new = ref_sparse;
    leaves_new = ref_leaves;
    ref_new    = ref_rdata;
    case (rec_q.pool)
      POOL_LF1: begin
        code_new.base = new_addr_q;
        ref_new       = RAM_DATA_W'(code_new);
      end
      POOL_LF2, POOL_LF3: begin
        if (rec_q.ref_dense) begin
          code_new.base = ref_code.base + delta_q;
          ref_new       = RAM_DATA_W'(code_new);
        end else begin
          sparse_new.base = ref_sparse.base + delta_q;
          ref_new         = RAM_DATA_W'(sparse_new);
        end
      end
      default: begin
        leaves_new[rec_q.ref_lane].data = PTR_W'(new_addr_q);
        ref_new[LEAF_WORD_W-1:0]        = leaves_new;
      end
    endcase
  end

  // ===========================================================================
  // Queue pushes
  // ===========================================================================

  logic                   copy_rsp;
  logic [POS_COUNT_W-1:0] reads_in_flight;
  logic                   copy_read;
  logic                   ref_read;
  logic                   ref_rsp;
  logic                   alloc_done;
  logic                   copy_last;

  assign copy_rsp = (state_q == ST_COPY) && copy_rsp_word.valid;
  assign reads_in_flight = push_count_q - rsp_count_q;

  // Every read in flight keeps one queue slot free for its write, and a response takes the push port
  assign copy_read = (state_q == ST_COPY) && !copy_rsp && (push_count_q < copy_words_q) &&
                     ((POS_COUNT_W'(copy_queue_count) + reads_in_flight) < POS_COUNT_W'(QUEUE_DEPTH));
  assign copy_last = copy_rsp && ((rsp_count_q + 1'b1) == copy_words_q);

  assign ref_read = (state_q == ST_REF_READ) && (ref_queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign ref_rsp = (state_q == ST_REF_WAIT) && ref_rsp_word.valid;

  always_comb begin
    reloc_ramq_push_valid = '0;
    reloc_ramq_push_req   = '0;

    if (copy_rsp) begin
      reloc_ramq_push_valid[copy_ram_q]     = 1'b1;
      reloc_ramq_push_req[copy_ram_q].write = 1'b1;
      reloc_ramq_push_req[copy_ram_q].addr  = new_addr_q + POOL_ADDR_W'(rsp_count_q);
      reloc_ramq_push_req[copy_ram_q].wdata = copy_rsp_word.rdata;
    end
    if (copy_read) begin
      reloc_ramq_push_valid[copy_ram_q]    = 1'b1;
      reloc_ramq_push_req[copy_ram_q].addr = rec_q.addr + POOL_ADDR_W'(push_count_q);
    end

    if (ref_read) begin
      reloc_ramq_push_valid[rec_q.ref_ram]    = 1'b1;
      reloc_ramq_push_req[rec_q.ref_ram].addr = ref_addr_q + POOL_ADDR_W'(ref_count_q);
    end
    if (state_q == ST_COMMIT) begin
      reloc_ramq_push_valid[rec_q.ref_ram]     = 1'b1;
      reloc_ramq_push_req[rec_q.ref_ram].write = 1'b1;
      reloc_ramq_push_req[rec_q.ref_ram].addr  = ref_addr_q + POOL_ADDR_W'(ref_count_q);
      reloc_ramq_push_req[rec_q.ref_ram].wdata = commit_data_q;
    end
  end

  assign reloc_commit_push = state_q == ST_COMMIT;

  // ===========================================================================
  // Allocator and free
  // ===========================================================================

  always_comb begin
    reloc_alloc_req            = '0;
    reloc_alloc_req.vrf        = reloc_vrf;
    reloc_alloc_req.pool       = rec_q.pool;
    reloc_alloc_req.size_class = rec_q.size_class;
    reloc_alloc_req.mode       = ALLOC_OWN;
  end

  assign reloc_alloc_req_valid = state_q == ST_ALLOC;
  assign alloc_done            = alloc_merge_rsp_valid &&
                                 ((state_q == ST_ALLOC_WAIT) || ((state_q == ST_ALLOC) && alloc_merge_req_ready));

  always_comb begin
    reloc_alloc_free            = '0;
    reloc_alloc_free.vrf        = reloc_vrf;
    reloc_alloc_free.pool       = rec_q.pool;
    reloc_alloc_free.size_class = rec_q.size_class;
    reloc_alloc_free.addr       = rec_q.addr;
  end

  assign reloc_alloc_free_valid = state_q == ST_FREE;

  assign reloc_done = (state_q == ST_DONE) && ramq_seq_idle;
  assign reloc_busy = state_q != ST_IDLE;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      order_q       <= '0;
      rec_q         <= '0;
      new_addr_q    <= '0;
      delta_q       <= '0;
      copy_ram_q    <= RAM_LF1;
      copy_cover_q  <= 1'b0;
      copy_words_q  <= '0;
      push_count_q  <= '0;
      rsp_count_q   <= '0;
      ref_addr_q    <= '0;
      ref_count_q   <= '0;
      commit_data_q <= '0;
      moved_q       <= '0;
      moved_addr_q  <= '0;
    end else begin
      case (state_q)

        ST_IDLE: begin
          if (reloc_start) begin
            order_q <= '0;
            moved_q <= '0;
            state_q <= ST_SELECT;
          end
        end

        // Next pool whose reserve is still out, one pool a cycle
        ST_SELECT: begin
          if (order_q == ORDER_W'(NUM_POOLS)) begin
            state_q <= ST_DONE;
          end else if (order_relocate) begin
            rec_q   <= order_rec;
            state_q <= ST_LOCATE;
          end else begin
            order_q <= order_q + 1'b1;
          end
        end

        ST_LOCATE: begin
          ref_addr_q <= ref_addr;
          state_q    <= ST_ALLOC;
        end

        // New block from the VRF's own free lists
        ST_ALLOC, ST_ALLOC_WAIT: begin
          if ((state_q == ST_ALLOC) && alloc_merge_req_ready) begin
            state_q <= ST_ALLOC_WAIT;
          end
          if (alloc_done) begin
            new_addr_q   <= alloc_merge_rsp_addr;
            delta_q      <= alloc_merge_rsp_addr - rec_q.addr;
            copy_ram_q   <= block_ram;
            copy_cover_q <= 1'b0;
            copy_words_q <= rec_q.words;
            push_count_q <= '0;
            rsp_count_q  <= '0;
            state_q      <= ST_COPY;
          end
        end

        // Block words, then the cover word of a chunk
        ST_COPY: begin
          if (copy_read) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (copy_rsp) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (copy_last) begin
            push_count_q <= '0;
            rsp_count_q  <= '0;
            if (chunk_pool && !copy_cover_q) begin
              copy_ram_q   <= cover_ram;
              copy_cover_q <= 1'b1;
              copy_words_q <= POS_COUNT_W'(1);
            end else begin
              state_q <= ST_BARRIER;
            end
          end
        end

        ST_BARRIER: begin
          if (ramq_seq_barrier) begin
            ref_count_q <= '0;
            state_q     <= ST_REF_READ;
          end
        end

        // Referrer words, one commit each
        ST_REF_READ: begin
          if (ref_read) begin
            state_q <= ST_REF_WAIT;
          end
        end

        ST_REF_WAIT: begin
          if (ref_rsp) begin
            commit_data_q <= ref_new;
            state_q       <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          state_q <= ST_COMMIT_WAIT;
        end

        ST_COMMIT_WAIT: begin
          if (ref_queue_count == '0) begin
            if ((ref_count_q + 1'b1) == ref_words) begin
              state_q <= ST_FREE;
            end else begin
              ref_count_q <= ref_count_q + 1'b1;
              state_q     <= ST_REF_READ;
            end
          end
        end

        // The allocator takes the lent page back as the reserve
        ST_FREE: begin
          if (alloc_merge_free_ready) begin
            if ((rec_q.pool == POOL_LF1) || (rec_q.pool == POOL_LF2)) begin
              moved_q[rec_q.pool==POOL_LF2]      <= 1'b1;
              moved_addr_q[rec_q.pool==POOL_LF2] <= new_addr_q;
            end
            order_q <= order_q + 1'b1;
            state_q <= ST_SELECT;
          end
        end

        ST_DONE: begin
          if (ramq_seq_idle) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
