// =============================================================================
// chn_lpm6_merge_reloc.sv : copy-back of blocks lent from the merge reserve
// =============================================================================

module chn_lpm6_merge_reloc
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic                  seq_reloc_start,
    input  m6_reloc_t             seq_reloc_rec,
    input  logic      [VRF_W-1:0] seq_reloc_vrf,
    output logic                  reloc_seq_done,
    output logic                  reloc_busy,

    // Request queues and read data
    output logic                                                reloc_ramq_push_valid,
    output m6_access_t                                          reloc_ramq_push,
    input  logic        [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_reloc_count,
    input  l6_ram_rsp_t [L6_NUM_RAMS-1:0]                       ram_merge_rsp,
    input  logic                                                ramq_reloc_idle,

    // Allocator
    input  logic         [L6_NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                            alloc_merge_quiet,
    output logic                            reloc_alloc_req_valid,
    input  logic                            alloc_merge_req_ready,
    output l6_pool_t                        reloc_alloc_pool,
    output logic         [     CLASS_W-1:0] reloc_alloc_class,
    input  logic                            alloc_merge_rsp_valid,
    input  logic         [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                            reloc_alloc_free_valid,
    input  logic                            alloc_merge_free_ready,
    output l6_free_req_t                    reloc_alloc_free
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_QUIET,
    ST_PICK,
    ST_ALLOC,
    ST_ALLOC_WAIT,
    ST_COPY_READ,
    ST_COPY_WAIT,
    ST_COPY_WRITE,
    ST_BARRIER,
    ST_REF_READ,
    ST_REF_WAIT,
    ST_REF_EDIT,
    ST_REF_WRITE,
    ST_DRAIN,
    ST_FREE,
    ST_HOME
  } state_e;

  // Block being moved: the segment first, so a moved chunk already holds the
  // new segment base
  typedef enum logic {
    MOVE_SEGMENT,
    MOVE_CHUNK
  } move_e;

  state_e                        state_q;
  move_e                         move_q;
  // The lent flags of the record are read from the sequencer's copy
  // verilator lint_off UNUSEDSIGNAL
  m6_reloc_t                     rec_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                          segment_todo_q;
  logic                          chunk_todo_q;
  logic      [  POOL_ADDR_W-1:0] new_addr_q;
  logic      [  POS_COUNT_W-1:0] word_q;
  logic      [L6_RAM_DATA_W-1:0] data_q;
  logic                          cover_q;

  // ===========================================================================
  // Geometry of the move
  // ===========================================================================

  l6_pool_t                      pool;
  l6_ram_t                       block_ram;
  l6_ram_t                       copy_ram;
  logic      [  POOL_ADDR_W-1:0] old_addr;
  logic      [  POS_COUNT_W-1:0] copy_words;
  logic      [  POS_COUNT_W-1:0] ref_words;
  l6_ram_t                       ref_ram;
  logic      [  POOL_ADDR_W-1:0] ref_addr;
  logic      [      CLASS_W-1:0] block_class;

  // Pool and RAM numbers of the record are registered at the start, so the
  // pushes select among registers
  l6_pool_t                      segment_pool_q;
  l6_pool_t                      chunk_pool_q;
  l6_ram_t                       segment_ram_q;
  l6_ram_t                       chunk_ram_q;
  l6_ram_t                       cover_ram_q;
  l6_ram_t                       ref_ram_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_pool_q <= '0;
      chunk_pool_q   <= '0;
      segment_ram_q  <= '0;
      chunk_ram_q    <= '0;
      cover_ram_q    <= '0;
      ref_ram_q      <= '0;
    end else if ((state_q == ST_IDLE) && seq_reloc_start) begin
      segment_pool_q <= seq_reloc_rec.group ? l6_pool_t'(L6_POOL_LF1) : m6_pool_leaf(seq_reloc_rec.stage);
      chunk_pool_q   <= m6_pool_chunk(seq_reloc_rec.stage);
      segment_ram_q  <= seq_reloc_rec.group ? l6_ram_t'(L6_RAM_LF1) : m6_ram_leaf(seq_reloc_rec.stage);
      chunk_ram_q    <= m6_ram_header(seq_reloc_rec.stage);
      cover_ram_q    <= m6_ram_cover(seq_reloc_rec.stage);
      ref_ram_q      <= m6_ram_bound(seq_reloc_rec.ref_ram);
    end
  end

  assign pool = (move_q == MOVE_CHUNK) ? chunk_pool_q : segment_pool_q;
  assign block_ram = (move_q == MOVE_CHUNK) ? chunk_ram_q : segment_ram_q;
  assign old_addr = (move_q == MOVE_CHUNK) ? rec_q.chunk_addr : rec_q.segment_addr;
  assign copy_words = (move_q == MOVE_CHUNK) ? (rec_q.dense ? POS_COUNT_W'(4) : POS_COUNT_W'(1)) : rec_q.words;
  assign block_class = (move_q == MOVE_CHUNK) ?
                       (rec_q.dense ? CLASS_W'(CLASS_DENSE) : CLASS_W'(CLASS_SPARSE)) : rec_q.segment_class;

  // A moved chunk takes its cover word along
  assign copy_ram = cover_q ? cover_ram_q : block_ram;

  // The referrer of a segment is the group word or the chunk words, that of
  // a chunk its parent's pointer leaf word
  assign ref_words = ((move_q == MOVE_SEGMENT) && !rec_q.group && rec_q.dense) ? POS_COUNT_W'(4) : POS_COUNT_W'(1);
  assign ref_ram = ((move_q == MOVE_SEGMENT) && !rec_q.group) ? chunk_ram_q : ref_ram_q;
  assign ref_addr = ((move_q == MOVE_SEGMENT) && !rec_q.group) ? (rec_q.chunk_addr | POOL_ADDR_W'(word_q)) :
                    rec_q.ref_addr;

  // ===========================================================================
  // Referrer rewrite
  // ===========================================================================

  logic [L6_RAM_DATA_W-1:0] ref_rsp;
  logic [L6_RAM_DATA_W-1:0] ref_new;

  // The referrer is edited from its registered read data
  assign ref_rsp = data_q;

  code_word_t    ref_code;
  sparse_word_t  ref_sparse;
  l6_leaf_word_t ref_leaves;
  l6_pointer_t   ref_pointer;

  assign ref_code    = code_word_t'(ref_rsp[NODE_WORD_W-1:0]);
  assign ref_sparse  = sparse_word_t'(ref_rsp[NODE_WORD_W-1:0]);
  assign ref_leaves  = l6_leaf_word_t'(ref_rsp[M6_LEAF_WORD_W-1:0]);
  assign ref_pointer = m6_leaf_pointer(ref_leaves[rec_q.ref_lane]);

  always_comb begin
    code_word_t    code;
    sparse_word_t  sparse;
    l6_leaf_word_t leaves;
    l6_pointer_t   pointer;
    code    = ref_code;
    sparse  = ref_sparse;
    leaves  = ref_leaves;
    pointer = ref_pointer;
    ref_new = ref_rsp;
    if (move_q == MOVE_CHUNK) begin
      pointer.addr                = new_addr_q;
      leaves[rec_q.ref_lane].data = pointer;
      ref_new                     = L6_RAM_DATA_W'(leaves);
    end else if (rec_q.group || !rec_q.dense) begin
      // Group word and sparse word keep the base in the same bits
      code.base = new_addr_q;
      sparse.base = new_addr_q;
      ref_new = rec_q.group ? L6_RAM_DATA_W'(code) : L6_RAM_DATA_W'(sparse);
    end else begin
      // Each dense word's base moves by the distance of the segment
      code.base = code.base - rec_q.segment_addr + new_addr_q;
      ref_new   = L6_RAM_DATA_W'(code);
    end
  end

  // ===========================================================================
  // Requests and handshakes
  // ===========================================================================

  logic copy_room;
  logic ref_room;

  assign copy_room = ramq_reloc_count[copy_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign ref_room  = ramq_reloc_count[ref_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);

  always_comb begin
    reloc_ramq_push_valid = 1'b0;
    reloc_ramq_push       = '0;
    case (state_q)
      ST_COPY_READ: begin
        reloc_ramq_push_valid = copy_room;
        reloc_ramq_push = '{
            write: 1'b0,
            ram: copy_ram,
            addr: cover_q ? old_addr : old_addr | POOL_ADDR_W'(word_q),
            data: '0
        };
      end
      ST_COPY_WRITE: begin
        reloc_ramq_push_valid = copy_room;
        reloc_ramq_push = '{
            write: 1'b1,
            ram: copy_ram,
            addr: cover_q ? new_addr_q : new_addr_q | POOL_ADDR_W'(word_q),
            data: data_q
        };
      end
      ST_REF_READ: begin
        reloc_ramq_push_valid = ref_room;
        reloc_ramq_push       = '{write: 1'b0, ram: ref_ram, addr: ref_addr, data: '0};
      end
      ST_REF_WRITE: begin
        reloc_ramq_push_valid = ref_room;
        reloc_ramq_push       = '{write: 1'b1, ram: ref_ram, addr: ref_addr, data: data_q};
      end
      default: ;
    endcase
  end

  assign reloc_alloc_req_valid  = state_q == ST_ALLOC;
  assign reloc_alloc_pool       = pool;
  assign reloc_alloc_class      = block_class;
  assign reloc_alloc_free_valid = state_q == ST_FREE;
  assign reloc_alloc_free       = '{vrf: seq_reloc_vrf, pool: pool, size_class: block_class, addr: old_addr};
  assign reloc_seq_done         = (state_q == ST_HOME) && alloc_merge_quiet && (alloc_merge_lent == '0);
  assign reloc_busy             = state_q != ST_IDLE;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      move_q         <= MOVE_SEGMENT;
      rec_q          <= '0;
      segment_todo_q <= 1'b0;
      chunk_todo_q   <= 1'b0;
      new_addr_q     <= '0;
      word_q         <= '0;
      data_q         <= '0;
      cover_q        <= 1'b0;
    end else begin
      case (state_q)

        ST_IDLE: begin
          if (seq_reloc_start) begin
            rec_q          <= seq_reloc_rec;
            segment_todo_q <= seq_reloc_rec.segment_lent;
            chunk_todo_q   <= seq_reloc_rec.chunk_lent;
            state_q        <= ST_QUIET;
          end
        end

        // The replaced blocks must be back in the VRF's pages first. A pool
        // whose reserve came home with them needs no move.
        ST_QUIET: begin
          if (alloc_merge_quiet) begin
            state_q <= ST_PICK;
          end
        end

        ST_PICK: begin
          word_q  <= '0;
          cover_q <= 1'b0;
          if (segment_todo_q) begin
            segment_todo_q <= 1'b0;
            move_q         <= MOVE_SEGMENT;
            state_q        <= alloc_merge_lent[segment_pool_q] ? ST_ALLOC : ST_PICK;
          end else if (chunk_todo_q) begin
            chunk_todo_q <= 1'b0;
            move_q       <= MOVE_CHUNK;
            state_q      <= alloc_merge_lent[chunk_pool_q] ? ST_ALLOC : ST_PICK;
          end else begin
            state_q <= ST_HOME;
          end
        end

        ST_ALLOC, ST_ALLOC_WAIT: begin
          if ((state_q == ST_ALLOC) && alloc_merge_req_ready) begin
            state_q <= ST_ALLOC_WAIT;
          end
          if (alloc_merge_rsp_valid) begin
            new_addr_q <= alloc_merge_rsp_addr;
            state_q    <= ST_COPY_READ;
          end
        end

        // Copy one word at a time
        ST_COPY_READ: begin
          if (copy_room) begin
            state_q <= ST_COPY_WAIT;
          end
        end

        ST_COPY_WAIT: begin
          if (ram_merge_rsp[copy_ram].valid) begin
            data_q  <= ram_merge_rsp[copy_ram].rdata;
            state_q <= ST_COPY_WRITE;
          end
        end

        ST_COPY_WRITE: begin
          if (copy_room) begin
            if (cover_q) begin
              state_q <= ST_BARRIER;
            end else if ((word_q + 1'b1) == copy_words) begin
              word_q  <= '0;
              cover_q <= move_q == MOVE_CHUNK;
              state_q <= (move_q == MOVE_CHUNK) ? ST_COPY_READ : ST_BARRIER;
            end else begin
              word_q  <= word_q + 1'b1;
              state_q <= ST_COPY_READ;
            end
          end
        end

        // The referrer moves only once every copy has been performed
        ST_BARRIER: begin
          word_q <= '0;
          if (ramq_reloc_idle) begin
            state_q <= ST_REF_READ;
          end
        end

        ST_REF_READ: begin
          if (ref_room) begin
            state_q <= ST_REF_WAIT;
          end
        end

        ST_REF_WAIT: begin
          if (ram_merge_rsp[ref_ram].valid) begin
            data_q  <= ram_merge_rsp[ref_ram].rdata;
            state_q <= ST_REF_EDIT;
          end
        end

        ST_REF_EDIT: begin
          data_q  <= ref_new;
          state_q <= ST_REF_WRITE;
        end

        ST_REF_WRITE: begin
          if (ref_room) begin
            if ((word_q + 1'b1) == ref_words) begin
              state_q <= ST_DRAIN;
            end else begin
              word_q  <= word_q + 1'b1;
              state_q <= ST_REF_READ;
            end
          end
        end

        // The lent block goes back through reclaim once no lookup can reach it
        ST_DRAIN: begin
          if (ramq_reloc_idle) begin
            state_q <= ST_FREE;
          end
        end

        ST_FREE: begin
          if (alloc_merge_free_ready) begin
            if (move_q == MOVE_SEGMENT) begin
              rec_q.segment_addr <= new_addr_q;
            end else begin
              rec_q.chunk_addr <= new_addr_q;
            end
            state_q <= ST_PICK;
          end
        end

        ST_HOME: begin
          if (reloc_seq_done) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
