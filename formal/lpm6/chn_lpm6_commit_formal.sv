// =============================================================================
// chn_lpm6_commit_formal.sv : IPv6 merge store commit order proof harness
// =============================================================================

module chn_lpm6_commit_formal
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         env_start,
    input logic                                                         env_step,
    input m6_store_cmd_t                                                env_cmd,
    input logic             [                1:0]                       env_free_push,
    input l6_free_req_t     [                1:0]                       env_free,
    input m6_build_result_t                                             env_result,
    input logic             [CHUNK_POSITIONS-1:0]                       env_heads_new,
    input logic             [   COUNT_GROUPS-1:0][     POS_COUNT_W-1:0] env_count_before,
    input logic             [   SPARSE_HEADS-1:0][          HEAD_W-1:0] env_sparse_head,
    input logic             [ M6_LEAF_WORD_W-1:0]                       env_read_data,
    input logic             [    L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] env_queue_count,
    input logic                                                         env_token_pop,
    input logic                                                         env_token_quiet,
    input logic                                                         env_commit_ok,
    input logic                                                         env_alloc_ready,
    input logic                                                         env_alloc_rsp_valid,
    input logic             [    POOL_ADDR_W-1:0]                       env_alloc_rsp_addr,
    input logic                                                         env_alloc_rsp_lent,
    input logic                                                         env_free_ready
);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Store unit
  // ===========================================================================

  // The builder answers a segment read three cycles after it
  localparam int unsigned READ_CYCLES = 3;

  logic                           read_request;
  logic         [READ_CYCLES-1:0] read_q;
  logic                           done;
  logic         [            1:0] push_valid;
  m6_access_t   [            1:0] push;
  logic                           queued_empty;
  logic                           alloc_req_valid;
  logic                           free_valid;
  l6_free_req_t                   free;

  chn_lpm6_merge_store dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_store_start         (env_start),
      .seq_store_step          (env_step),
      .seq_store_cmd           (env_cmd),
      .seq_store_free_push     (env_free_push),
      .seq_store_free          (env_free),
      .store_seq_done          (done),
      .store_seq_pointer       (),
      .store_seq_group_word    (),
      .store_seq_reloc         (),
      .build_store_result      (env_result),
      .build_store_heads_new   (env_heads_new),
      .build_store_count_before(env_count_before),
      .build_store_sparse_head (env_sparse_head),
      .store_build_read_valid  (read_request),
      .store_build_read_addr   (),
      .build_store_read_valid  (read_q[READ_CYCLES-1]),
      .build_store_read_data   (env_read_data),
      .store_ramq_push_valid   (push_valid),
      .store_ramq_push         (push),
      .ramq_store_count        (env_queue_count),
      .ramq_store_idle         (queued_empty),
      .token_store_quiet       (env_token_quiet),
      .token_store_commit_ok   (env_commit_ok),
      .merge_alloc_req_valid   (alloc_req_valid),
      .alloc_merge_req_ready   (env_alloc_ready),
      .store_alloc_pool        (),
      .store_alloc_class       (),
      .alloc_merge_rsp_valid   (env_alloc_rsp_valid),
      .alloc_merge_rsp_addr    (env_alloc_rsp_addr),
      .alloc_merge_rsp_lent    (env_alloc_rsp_lent),
      .merge_alloc_free_valid  (free_valid),
      .alloc_merge_free_ready  (env_free_ready),
      .merge_alloc_free        (free)
  );

  // ===========================================================================
  // Queued writes, performed by tokens, and the store's runs
  // ===========================================================================

  localparam int unsigned QUEUED_W = 6;

  logic             [       QUEUED_W-1:0]                  queued;
  logic                                                    commit_push;
  logic                                                    run_open;
  logic                                                    run_commit;
  m6_store_cmd_t                                           run_cmd;
  m6_build_result_t                                        run_result;
  logic             [CHUNK_POSITIONS-1:0]                  run_heads;
  logic             [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] run_counts;
  logic             [   SPARSE_HEADS-1:0][     HEAD_W-1:0] run_sparse;
  logic             [                1:0]                  commits;
  logic                                                    pushed_after_commit;
  logic                                                    performed;
  logic                                                    alloc_open;

  assign queued_empty = (queued == '0);
  assign commit_push  = dut.commit_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued              <= '0;
      run_open            <= 1'b0;
      run_commit          <= 1'b0;
      run_cmd             <= '0;
      run_result          <= '0;
      run_heads           <= '0;
      run_counts          <= '0;
      run_sparse          <= '0;
      commits             <= '0;
      pushed_after_commit <= 1'b0;
      performed           <= 1'b0;
      alloc_open          <= 1'b0;
      read_q              <= '0;
    end else begin
      read_q <= {read_q[READ_CYCLES-2:0], read_request};
      queued <= queued + QUEUED_W'(push_valid[0]) + QUEUED_W'(push_valid[1])
                - QUEUED_W'(env_token_pop && !queued_empty);
      if (env_start && !run_open) begin
        run_open            <= 1'b1;
        run_commit          <= env_cmd.kind == M6_STORE_COMMIT;
        run_cmd             <= env_cmd;
        run_result          <= env_result;
        run_heads           <= env_heads_new;
        run_counts          <= env_count_before;
        run_sparse          <= env_sparse_head;
        commits             <= '0;
        pushed_after_commit <= 1'b0;
        performed           <= 1'b0;
      end
      if (done) begin
        run_open <= 1'b0;
      end
      if (commit_push && commits != 2'd3) begin
        commits <= commits + 1'b1;
      end
      if (commits != '0 && !commit_push && push_valid != '0) begin
        pushed_after_commit <= 1'b1;
      end
      if (commits != '0 && queued_empty) begin
        performed <= 1'b1;
      end
      if (alloc_req_valid && env_alloc_ready) begin
        alloc_open <= 1'b1;
      end else if (env_alloc_rsp_valid) begin
        alloc_open <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment: the sequencer and the allocator
  // ===========================================================================

  always_comb begin
    // One store command at a time, with a commit only of a write
    if (env_start) begin
      assume (!run_open && rst_n);
      if (env_cmd.kind == M6_STORE_COMMIT) begin
        assume (env_cmd.commit.write && (!env_cmd.commit_cover_valid || env_cmd.commit_cover.write));
      end
    end
    // The command and the built node stay as they were while the store runs
    if (run_open) begin
      assume (env_cmd == run_cmd && env_result == run_result && env_heads_new == run_heads);
      assume (env_count_before == run_counts && env_sparse_head == run_sparse);
    end

    // The allocator answers once a request is taken
    if (env_alloc_rsp_valid) begin
      assume (alloc_open);
    end
    for (int ram = 0; ram < L6_NUM_RAMS; ram++) begin
      assume (env_queue_count[ram] <= M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A commit goes into empty queues, once every token that could carry an
      // earlier write has passed, so its token carries nothing queued before
      // it
      if (commit_push) begin
        assert (queued_empty && env_commit_ok);
        assert (push[0] == run_cmd.commit);
        assert (run_open && run_commit && commits == '0);
        if (push_valid[1]) begin
          assert (env_token_quiet && run_cmd.commit_cover_valid && push[1] == run_cmd.commit_cover);
        end
      end

      // Exactly one commit a commit command, nothing pushed behind it in the
      // same run, and a node's own writes carry no commit
      if (done && run_open) begin
        assert (commits == (run_commit ? 2'd1 : 2'd0));
      end
      assert (!pushed_after_commit);

      // Replaced blocks are freed only once the commit has been performed
      if (free_valid) begin
        assert (run_commit && performed);
      end
    end
  end

endmodule
