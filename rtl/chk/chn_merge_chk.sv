// =============================================================================
// chn_merge_chk.sv : merge engine protocol and commit assertions
// =============================================================================

module chn_merge_chk
  import chn_pkg::*;
#(
    // Cycles from a round start until the held long entry finishes its next step: a full delta
    // buffer of short entries at the slowest measured short merge, and one step, at one token in 8
    parameter int unsigned ROUND_BOUND = 512 * 1024
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                   delta_merge_valid,
    input logic [DELTA_IDX_W-1:0] delta_merge_idx,
    input logic [      LEN_W-1:0] delta_merge_len,
    input logic                   merge_delta_take,
    input logic                   merge_delta_retire,
    input logic [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    input logic                   merge_delta_round_start,
    input logic                   merge_delta_long_held,
    input logic                   merge_regs_done,
    input logic                   seq_busy,
    input logic                   step_resume,
    input logic                   step_end,
    input logic                   step_ahead_end,
    input logic                   step_ahead_held,
    input logic                   seq_build_start,
    input logic                   ramq_idle,
    input logic                   reloc_busy,

    input logic                    merge_fe_want,
    input ram_req_t [NUM_RAMS-1:0] merge_ram_req,
    input logic     [NUM_RAMS-1:0] ram_merge_pop,
    input logic     [NUM_RAMS-1:0] ramq_push_valid,
    input ram_req_t [NUM_RAMS-1:0] ramq_push_req,
    input logic     [NUM_RAMS-1:0] ramq_push_ready,
    input logic                    seq_commit_push,
    input logic                    cover_ramq_push_valid,
    input logic     [NUM_RAMS-1:0] seq_ramq_push_valid,
    input ram_e                    cover_ram,
    input logic                    cover_push_valid,
    input logic                    cover_push_ready,

    input logic                       merge_alloc_req_valid,
    input logic                       alloc_merge_req_ready,
    input alloc_req_t                 merge_alloc_req,
    input logic                       alloc_merge_rsp_valid,
    input logic                       merge_alloc_free_valid,
    input logic                       alloc_merge_free_ready,
    input free_req_t                  merge_alloc_free,
    input logic       [NUM_POOLS-1:0] alloc_merge_lent,

    input logic [3:0] seq_state,
    input logic [1:0] node_level,
    input logic       node_dense,
    input logic       node_empty,
    input logic [1:0] build_op,
    input logic       result_changed,
    input logic       result_occupied,
    input logic       new_dense,
    input logic       chunk_written
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Model state
  // ===========================================================================

  logic                   step_open_q;
  logic [DELTA_IDX_W-1:0] step_idx_q;
  logic                   held_q;
  logic [DELTA_IDX_W-1:0] held_idx_q;
  logic                   round_q;
  logic [           31:0] round_cycles_q;
  logic [  DELTA_IDX_W:0] round_takes_q;
  logic                   take_long;
  logic                   alloc_open_q;
  logic [   NUM_RAMS-1:0] writes_clear;

  assign take_long = long_entry(delta_merge_len);

  // A step runs from a take or resume to its end. A step whose next group was
  // loaded ahead ends when that group starts to build, and the entry stays open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_open_q    <= 1'b0;
      step_idx_q     <= '0;
      held_q         <= 1'b0;
      held_idx_q     <= '0;
      round_q        <= 1'b0;
      round_cycles_q <= '0;
      round_takes_q  <= '0;
      alloc_open_q   <= 1'b0;
    end else begin
      if (merge_delta_take) begin
        step_open_q <= 1'b1;
        step_idx_q  <= delta_merge_idx;
        if (take_long) begin
          held_q     <= 1'b1;
          held_idx_q <= delta_merge_idx;
        end
      end else if (step_resume) begin
        step_open_q <= 1'b1;
        step_idx_q  <= held_idx_q;
      end else if (merge_delta_retire || step_end) begin
        step_open_q <= 1'b0;
      end
      if (merge_delta_retire && held_q && (merge_delta_retire_idx == held_idx_q)) begin
        held_q <= 1'b0;
      end

      // The round after the last step has no long entry left to bound
      if (merge_delta_round_start && !merge_delta_retire) begin
        round_q        <= 1'b1;
        round_cycles_q <= '0;
        round_takes_q  <= '0;
      end else if (round_q) begin
        round_cycles_q <= round_cycles_q + 1'b1;
        round_takes_q  <= round_takes_q + (DELTA_IDX_W + 1)'(merge_delta_take);
        if (merge_delta_retire && (merge_delta_retire_idx == held_idx_q)) begin
          round_q <= 1'b0;
        end
      end

      if (merge_alloc_req_valid && alloc_merge_req_ready && !alloc_merge_rsp_valid) begin
        alloc_open_q <= 1'b1;
      end else if (alloc_merge_rsp_valid) begin
        alloc_open_q <= 1'b0;
      end
    end
  end

  // Writes of the sequencer waiting in each queue. A shadow of each queue keeps
  // the origin of every request in order, because a cover write of the cover
  // engine may still wait behind the barrier once the engine has gone idle.
  // Covers rewrite chunks that are already reachable, so a commit need not
  // wait for them.
  localparam int unsigned SHADOW = 8;

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_count
    logic              push;
    logic              pop;
    logic              from_seq;
    logic [SHADOW-1:0] seq_write_q;
    logic [       3:0] depth_q;

    assign push            = ramq_push_valid[r] && ramq_push_ready[r];
    assign pop             = ram_merge_pop[r] && merge_ram_req[r].valid;
    assign from_seq        = ramq_push_req[r].write && !(cover_ramq_push_valid && (cover_ram == ram_e'(r)));
    assign writes_clear[r] = (seq_write_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_write_q <= '0;
        depth_q     <= '0;
      end else begin
        logic [SHADOW-1:0] shifted;
        logic [       3:0] depth;
        shifted = pop ? (seq_write_q >> 1) : seq_write_q;
        depth   = depth_q - 4'(pop);
        if (push) begin
          shifted[depth[2:0]] = from_seq;
        end
        seq_write_q <= shifted;
        depth_q     <= depth + 4'(push);
      end
    end
  end

  // ===========================================================================
  // Delta hand-off
  // ===========================================================================

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_take |-> delta_merge_valid && init_done && !seq_busy && !step_open_q);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_retire |-> step_open_q && (merge_delta_retire_idx == step_idx_q));

  // ===========================================================================
  // Long entries in group steps
  // ===========================================================================

  a_one_long_held :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_take && take_long |-> !held_q);

  a_held_flag :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_long_held == held_q);

  a_resume_held :
  assert property (@(posedge clk) disable iff (!rst_n) step_resume |-> held_q && !step_open_q && !merge_delta_take);

  a_retire_at_step_end :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_retire |-> step_end);

  a_round_after_long_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_round_start |-> held_q && step_open_q && (step_idx_q == held_idx_q));

  // Nothing of the step is left in flight when it ends
  a_step_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_retire || step_end || step_ahead_end |-> ramq_idle && !reloc_busy && !alloc_open_q &&
      !merge_alloc_req_valid && !merge_alloc_free_valid);

  // A group loaded ahead is built only once the step before it has ended
  a_build_after_step_end :
  assert property (@(posedge clk) disable iff (!rst_n) seq_build_start && step_ahead_held |-> step_ahead_end);

  a_round_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    round_q |-> (round_cycles_q < ROUND_BOUND) && (round_takes_q < (DELTA_IDX_W + 1)'(DELTA_ENTRIES)));

  a_reserve_home :
  assert property (@(posedge clk) disable iff (!rst_n) !step_open_q |-> alloc_merge_lent == '0);

  a_done_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n) merge_regs_done == merge_delta_retire);

  // ===========================================================================
  // Request queues and commits
  // ===========================================================================

  a_commit_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit_push |-> &writes_clear);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (ramq_push_valid & ~ramq_push_ready) == '0);

  a_cover_push_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) cover_ramq_push_valid |-> !seq_ramq_push_valid[cover_ram]);

  a_cover_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cover_push_valid |-> cover_push_ready);

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    a_want_with_request :
    assert property (@(posedge clk) disable iff (!rst_n) merge_ram_req[r].valid |-> merge_fe_want);

    a_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_ram_req[r].valid && !ram_merge_pop[r] |=> merge_ram_req[r].valid && $stable(
        merge_ram_req[r]
    ));
  end

  // ===========================================================================
  // Allocator handshakes
  // ===========================================================================

  a_alloc_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_merge_rsp_valid |-> alloc_open_q || (merge_alloc_req_valid && alloc_merge_req_ready));

  a_alloc_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) merge_alloc_req_valid |-> !alloc_open_q);

  a_alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_alloc_req_valid && !alloc_merge_req_ready |=> merge_alloc_req_valid && $stable(
      merge_alloc_req
  ));

  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_alloc_free_valid && !alloc_merge_free_ready |=> merge_alloc_free_valid && $stable(
      merge_alloc_free
  ));

  a_no_free_of_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_alloc_free_valid && (merge_alloc_free.pool == POOL_LF1) |-> merge_alloc_free.addr != '0);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // Sequencer states and builder operation as encoded by the units
  localparam logic [3:0] SEQ_DECIDE = 4'd8;
  localparam logic [3:0] SEQ_STORE = 4'd9;
  localparam logic [1:0] OP_WALK = 2'd0;

  logic rebuilt;
  logic chunk_linked;
  logic cover_write;

  assign rebuilt      = (seq_state == SEQ_DECIDE) && (build_op != OP_WALK) && result_changed;
  assign chunk_linked = (seq_state == SEQ_STORE) && chunk_written;
  assign cover_write  = cover_ramq_push_valid && ramq_push_req[cover_ram].write;

  // Node rebuilds
  c_leaf_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) rebuilt && node_level == 2'd1);

  c_chunk_create :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && node_empty);

  c_chunk_sparse_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && !node_empty && !node_dense && !new_dense);

  c_chunk_dense_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && !node_empty && node_dense && new_dense);

  c_sparse_to_dense :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && !node_empty && !node_dense && new_dense);

  c_dense_to_sparse :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && !node_empty && node_dense && !new_dense);

  c_level3_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_linked && node_level == 2'd3);

  c_chunk_removed :
  cover property (@(posedge clk) disable iff (!rst_n) rebuilt && node_level != 2'd1 && !result_occupied);

  c_cover_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) cover_write);

  // Entries and group steps
  c_take_default :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && delta_merge_len == '0);

  c_take_long :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && delta_merge_len inside {[1 : 9]});

  c_step_resume :
  cover property (@(posedge clk) disable iff (!rst_n) step_resume);

  c_step_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) step_ahead_held && seq_build_start);

  c_long_held_retire :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_retire && merge_delta_long_held);

  // Merge reserve
  c_reserve_lent :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_merge_lent != '0);

  c_reserve_lent_long :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_merge_lent != '0 && merge_delta_long_held);

  // No disable condition, because the cover watches the reset itself
  c_reset_mid_merge :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(seq_busy));

  /* verilator lint_on SYNCASYNCNET */

endmodule
