// =============================================================================
// chn_merge_commit.sv : merge node write, commit and free
// =============================================================================

module chn_merge_commit
  import chn_pkg::*;
  import chn_merge_pkg::*;
  import chn_merge_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer and node access
    input  store_cmd_t                     seq_commit_cmd,
    output store_state_t                   commit_seq_state,
    output logic                           commit_seq_alloc_done,
    output logic                           commit_seq_chunk_written,
    input  logic                           access_commit_read_issue,
    input  logic                           access_commit_chunk_push,
    input  logic                           access_commit_cover_push,
    input  logic         [POS_COUNT_W-1:0] access_commit_new_words,
    input  logic         [            2:0] access_commit_chunk_words,
    input  code_word_t                     access_commit_group_word,
    input  logic                           access_commit_clear,
    input  logic         [            1:0] seq_commit_level,
    input  logic         [POOL_ADDR_W-1:0] seq_commit_group_addr,
    input  logic                           build_commit_occupied,
    input  logic                           build_commit_read_valid,
    input  logic                           ramq_commit_barrier,

    // Allocator
    output logic                        merge_alloc_req_valid,
    input  logic                        alloc_merge_req_ready,
    input  logic                        alloc_merge_rsp_valid,
    input  logic      [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    output logic                        merge_alloc_free_valid,
    input  logic                        alloc_merge_free_ready,
    output free_req_t                   merge_alloc_free
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ALLOC,
    ST_ALLOC_WAIT,
    ST_WRITE,
    ST_BARRIER,
    ST_COMMIT,
    ST_COMMIT_WAIT,
    ST_FREE,
    ST_NEXT
  } state_e;

  state_e                       state_q;

  // Write counters and new blocks
  logic       [POS_COUNT_W-1:0] push_count_q;
  logic       [POS_COUNT_W-1:0] rsp_count_q;
  logic       [            2:0] chunk_count_q;
  logic                         cover_done_q;
  logic                         alloc_chunk_q;
  logic       [POOL_ADDR_W-1:0] segment_new_q;
  logic       [POOL_ADDR_W-1:0] chunk_new_q;

  // Commit and staged frees
  ram_e                         commit_ram_q;
  logic       [POOL_ADDR_W-1:0] commit_addr_q;
  logic       [ RAM_DATA_W-1:0] commit_data_q;
  free_req_t  [ FREE_SLOTS-1:0] free_slot_q;
  logic       [            2:0] free_count_q;
  logic       [            2:0] free_drain_q;

  store_cmd_t                   cmd;

  assign cmd = seq_commit_cmd;

  // ===========================================================================
  // Handshakes and state seen by the sequencer
  // ===========================================================================

  logic alloc_done;
  logic chunk_written;

  assign commit_seq_alloc_done = alloc_done;
  assign commit_seq_chunk_written = chunk_written;

  assign merge_alloc_req_valid = state_q == ST_ALLOC;
  assign alloc_done             = alloc_merge_rsp_valid &&
                                  ((state_q == ST_ALLOC_WAIT) || ((state_q == ST_ALLOC) && alloc_merge_req_ready));
  assign merge_alloc_free_valid = (state_q == ST_FREE) && (free_drain_q != free_count_q);
  assign merge_alloc_free = free_slot_q[free_drain_q];

  assign chunk_written = (state_q == ST_WRITE) && (seq_commit_level != LEVEL_1) &&
      (rsp_count_q == access_commit_new_words) && (chunk_count_q == access_commit_chunk_words) && cover_done_q;

  always_comb begin
    commit_seq_state             = '0;
    commit_seq_state.write       = state_q == ST_WRITE;
    commit_seq_state.commit      = state_q == ST_COMMIT;
    commit_seq_state.done        = state_q == ST_NEXT;
    commit_seq_state.push_count  = push_count_q;
    commit_seq_state.rsp_count   = rsp_count_q;
    commit_seq_state.chunk_count = chunk_count_q;
    commit_seq_state.cover_done  = cover_done_q;
    commit_seq_state.alloc_chunk = alloc_chunk_q;
    commit_seq_state.segment_new = segment_new_q;
    commit_seq_state.chunk_new   = chunk_new_q;
    commit_seq_state.commit_ram  = commit_ram_q;
    commit_seq_state.commit_addr = commit_addr_q;
    commit_seq_state.commit_data = commit_data_q;
  end

  // ===========================================================================
  // Write, commit and free
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      push_count_q  <= '0;
      rsp_count_q   <= '0;
      chunk_count_q <= '0;
      cover_done_q  <= 1'b0;
      alloc_chunk_q <= 1'b0;
      segment_new_q <= '0;
      chunk_new_q   <= '0;
      commit_ram_q  <= RAM_G1;
      commit_addr_q <= '0;
      commit_data_q <= '0;
      free_slot_q   <= '0;
      free_count_q  <= '0;
      free_drain_q  <= '0;
    end else begin
      // Decision on a rebuilt node
      if (cmd.decide) begin
        push_count_q  <= '0;
        rsp_count_q   <= '0;
        chunk_count_q <= '0;
        cover_done_q  <= 1'b0;
        alloc_chunk_q <= 1'b0;
      end
      if (cmd.free_push[0]) begin
        free_slot_q[free_count_q] <= cmd.free[0];
      end
      if (cmd.free_push[1]) begin
        free_slot_q[free_count_q+1'b1] <= cmd.free[1];
      end
      if (cmd.free_push != '0) begin
        free_count_q <= free_count_q + (cmd.free_push[1] ? 3'd2 : 3'd1);
      end

      case (state_q)

        ST_IDLE: begin
          if (cmd.start) begin
            if (cmd.entry == STORE_ALLOC) begin
              state_q <= ST_ALLOC;
            end else if (cmd.entry == STORE_WRITE) begin
              segment_new_q <= '0;
              state_q       <= ST_WRITE;
            end else if (cmd.entry == STORE_BARRIER) begin
              commit_ram_q  <= cmd.commit_ram;
              commit_addr_q <= cmd.commit_addr;
              commit_data_q <= cmd.commit_data;
              state_q       <= ST_BARRIER;
            end else begin
              state_q <= ST_NEXT;
            end
          end
        end

        // Blocks for the new node
        ST_ALLOC, ST_ALLOC_WAIT: begin
          if ((state_q == ST_ALLOC) && alloc_merge_req_ready) begin
            state_q <= ST_ALLOC_WAIT;
          end
          if (alloc_done) begin
            if (alloc_chunk_q) begin
              chunk_new_q <= alloc_merge_rsp_addr;
              state_q     <= ST_WRITE;
            end else begin
              segment_new_q <= alloc_merge_rsp_addr;
              if (seq_commit_level == LEVEL_1) begin
                state_q <= ST_WRITE;
              end else begin
                alloc_chunk_q <= 1'b1;
                state_q       <= ST_ALLOC;
              end
            end
          end
        end

        ST_WRITE: begin
          if (access_commit_read_issue) begin
            push_count_q <= push_count_q + 1'b1;
          end
          if (build_commit_read_valid) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (access_commit_chunk_push) begin
            chunk_count_q <= chunk_count_q + 1'b1;
          end
          if (access_commit_cover_push) begin
            cover_done_q <= 1'b1;
          end
          if (seq_commit_level == LEVEL_1) begin
            if (!build_commit_occupied || (rsp_count_q == access_commit_new_words)) begin
              commit_ram_q  <= RAM_G1;
              commit_addr_q <= seq_commit_group_addr;
              commit_data_q <= RAM_DATA_W'(access_commit_group_word);
              state_q       <= ST_BARRIER;
            end
          end else if (chunk_written) begin
            // The sequencer links the chunk into its parent
            state_q <= ST_IDLE;
          end
        end

        // Commit once every write it exposes has left its queue
        ST_BARRIER: begin
          if (ramq_commit_barrier) begin
            state_q <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          state_q <= ST_COMMIT_WAIT;
        end

        ST_COMMIT_WAIT: begin
          if (access_commit_clear) begin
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
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
