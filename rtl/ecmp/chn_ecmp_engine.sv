// =============================================================================
// chn_ecmp_engine.sv : group command sequencer and table accesses
// =============================================================================

module chn_ecmp_engine
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command unit
    input  logic         cmd_engine_valid,
    input  ecmp_cmd_t    cmd_engine_cmd,
    output logic         engine_cmd_done,
    output ecmp_status_e engine_cmd_code,

    // Table accesses
    output logic                          maint_fe_want,
    input  logic                          fe_maint_grant,
    output maint_req_t                    maint_fe_req,
    input  logic                          pipe_maint_rsp_valid,
    input  logic       [GROUP_WORD_W-1:0] pipe_maint_rsp_data,

    // Region allocator
    output logic                    engine_region_alloc_req,
    output logic [SIZE_CLASS_W-1:0] engine_region_alloc_class,
    input  logic                    region_engine_alloc_done,
    input  logic                    region_engine_alloc_ok,
    input  logic [      UNIT_W-1:0] region_engine_alloc_base,
    output logic                    engine_region_free_req,
    output logic [      UNIT_W-1:0] engine_region_free_base,
    output logic [SIZE_CLASS_W-1:0] engine_region_free_class,

    // Status and counters
    output logic             engine_init_done,
    output logic             engine_busy,
    output logic             engine_rewrite,
    output logic [GROUP_W:0] engine_groups
);

  // Every access in the request queue or in flight holds a token. A rewrite
  // read keeps its token until its bucket is decided, so the write it may
  // cause always finds room in the queue.
  localparam int unsigned REQ_COUNT_W = $clog2(MAINT_QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN_W = $clog2(REGION_DRAIN_CYCLES + 1);

  engine_state_e                       state_q;
  // The seq goes out from the command queue, and the stored member count is
  // superseded by the count pass
  /* verilator lint_off UNUSEDSIGNAL */
  ecmp_cmd_t                           cmd_q;
  group_word_t                         group_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   SIZE_CLASS_W-1:0] class_q;
  logic          [         UNIT_W-1:0] base_q;
  logic          [GROUP_BUCKETS_W-1:0] buckets;
  ecmp_status_e                        code_q;
  logic          [ MEMBER_COUNT_W-1:0] members_next_q;

  assign buckets = class_buckets(class_q);

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic                            rsp_valid_q;
  logic                            count_valid_q;
  logic                            rewrite_valid_q;
  logic         [GROUP_WORD_W-1:0] rsp_data_q;
  bucket_word_t                    rsp_bucket;
  group_word_t                     rsp_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q     <= 1'b0;
      count_valid_q   <= 1'b0;
      rewrite_valid_q <= 1'b0;
    end else begin
      rsp_valid_q     <= pipe_maint_rsp_valid;
      count_valid_q   <= pipe_maint_rsp_valid && (state_q == ENGINE_COUNT);
      rewrite_valid_q <= pipe_maint_rsp_valid && (state_q == ENGINE_REWRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_maint_rsp_valid) begin
      rsp_data_q <= pipe_maint_rsp_data;
    end
  end

  assign rsp_bucket = bucket_word_t'(rsp_data_q[BUCKET_WORD_W-1:0]);
  assign rsp_group  = group_word_t'(rsp_data_q);

  // ===========================================================================
  // Working set, divider and ranking
  // ===========================================================================

  logic                                                    set_clear;
  logic                                                    set_count_valid;
  logic                                                    set_rewrite_valid;
  logic         [ MEMBER_COUNT_W-1:0]                      set_size;
  logic                                                    set_member_found;
  logic                                                    set_new_found;
  logic                                                    set_overflow;
  logic                                                    set_append;
  logic                                                    set_prepare;
  logic         [    MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] set_counts;
  logic         [    MAX_MEMBERS-1:0]                      set_stay;
  logic                                                    set_decide_valid;
  logic                                                    set_write_valid;
  bucket_word_t                                            set_write_word;

  logic                                                    div_start;
  logic         [ MEMBER_COUNT_W-1:0]                      div_divisor;
  logic                                                    div_done;
  logic         [GROUP_BUCKETS_W-1:0]                      div_quotient;
  logic         [ MEMBER_COUNT_W-1:0]                      div_remainder;

  logic                                                    rank_start;
  logic                                                    rank_done;
  logic         [    MAX_MEMBERS-1:0]                      rank_plus;

  assign set_count_valid   = count_valid_q;
  assign set_rewrite_valid = rewrite_valid_q;

  chn_ecmp_engine_set u_set (
      .clk              (clk),
      .rst_n            (rst_n),
      .set_clear        (set_clear),
      .set_opcode       (cmd_q.opcode),
      .set_member       (cmd_q.member),
      .set_new_member   (cmd_q.new_member),
      .set_count_valid  (set_count_valid),
      .set_rewrite_valid(set_rewrite_valid),
      .set_bucket       (rsp_bucket),
      .set_size         (set_size),
      .set_member_found (set_member_found),
      .set_new_found    (set_new_found),
      .set_overflow     (set_overflow),
      .set_append       (set_append),
      .set_prepare      (set_prepare),
      .set_quotient     (div_quotient),
      .set_plus         (rank_plus),
      .set_counts       (set_counts),
      .set_stay         (set_stay),
      .set_decide_valid (set_decide_valid),
      .set_write_valid  (set_write_valid),
      .set_write_word   (set_write_word)
  );

  chn_ecmp_engine_div u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_start    (div_start),
      .div_dividend (buckets),
      .div_divisor  (div_divisor),
      .div_done     (div_done),
      .div_quotient (div_quotient),
      .div_remainder(div_remainder)
  );

  chn_ecmp_engine_rank u_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .rank_start (rank_start),
      .rank_counts(set_counts),
      .rank_stay  (set_stay),
      .rank_extra (div_remainder),
      .rank_done  (rank_done),
      .rank_plus  (rank_plus)
  );

  // ===========================================================================
  // Request queue
  // ===========================================================================

  logic                         push_valid;
  maint_req_t                   push_req;
  logic                         push_ready;
  logic       [REQ_COUNT_W-1:0] req_count;
  logic       [REQ_COUNT_W-1:0] tokens_q;
  logic                         token_free;
  logic                         grant_write;
  logic                         rsp_release;
  logic                         decide_release;
  logic                         new_push;

  chn_fifo #(
      .WIDTH($bits(maint_req_t)),
      .DEPTH(MAINT_QUEUE_DEPTH)
  ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_req),
      .pop_valid (maint_fe_want),
      .pop_ready (fe_maint_grant),
      .pop_data  (maint_fe_req),
      .count     (req_count)
  );

  assign token_free = tokens_q != REQ_COUNT_W'(MAINT_QUEUE_DEPTH);
  assign grant_write    = fe_maint_grant && maint_fe_want &&
      (maint_fe_req.op inside {MAINT_GROUP_WRITE, MAINT_BUCKET_WRITE});
  assign rsp_release = pipe_maint_rsp_valid && (state_q != ENGINE_REWRITE);
  assign decide_release = set_decide_valid && !set_write_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_q + REQ_COUNT_W'(new_push) - REQ_COUNT_W'(grant_write) - REQ_COUNT_W'(rsp_release) -
          REQ_COUNT_W'(decide_release);
    end
  end

  // ===========================================================================
  // Access issue
  // ===========================================================================

  logic        [GROUP_BUCKETS_W-1:0] issue_index_q;
  logic                              issue_done_q;
  logic                              issue_last;
  logic                              issue;
  logic        [GROUP_BUCKETS_W-1:0] rsp_index_q;
  logic        [GROUP_BUCKETS_W-1:0] decide_index_q;
  logic                              decide_write;
  logic        [       BUCKET_W-1:0] region_addr;
  logic        [        GROUP_W-1:0] init_group_q;
  group_word_t                       commit_word;

  assign region_addr  = {base_q, UNIT_SHIFT'(0)};
  assign issue_last   = issue_index_q == (buckets - 1'b1);
  assign decide_write = set_decide_valid && set_write_valid;

  // DESTROY writes the word all zero
  always_comb begin
    commit_word = '0;
    if (cmd_q.opcode != ECMP_DESTROY) begin
      commit_word.active     = 1'b1;
      commit_word.base       = base_q;
      commit_word.size_class = class_q;
      commit_word.members    = members_next_q;
    end
  end

  // A decided write goes ahead of a new access, because read data cannot be
  // held back
  always_comb begin
    issue    = 1'b0;
    new_push = 1'b0;
    push_req = '0;
    if (decide_write) begin
      push_req.op    = MAINT_BUCKET_WRITE;
      push_req.addr  = region_addr | BUCKET_W'(decide_index_q);
      push_req.wdata = GROUP_WORD_W'(set_write_word);
    end else if (token_free) begin
      case (state_q)
        ENGINE_INIT: begin
          new_push      = 1'b1;
          push_req.op   = MAINT_GROUP_WRITE;
          push_req.addr = BUCKET_W'(init_group_q);
        end
        ENGINE_GROUP_READ: begin
          new_push      = 1'b1;
          push_req.op   = MAINT_GROUP_READ;
          push_req.addr = BUCKET_W'(cmd_q.group);
        end
        ENGINE_CLEAR: begin
          issue         = 1'b1;
          new_push      = 1'b1;
          push_req.op   = MAINT_BUCKET_WRITE;
          push_req.addr = region_addr | BUCKET_W'(issue_index_q);
        end
        ENGINE_COUNT, ENGINE_REWRITE: begin
          issue         = !issue_done_q;
          new_push      = !issue_done_q;
          push_req.op   = MAINT_BUCKET_READ;
          push_req.addr = region_addr | BUCKET_W'(issue_index_q);
        end
        ENGINE_COMMIT: begin
          new_push       = 1'b1;
          push_req.op    = MAINT_GROUP_WRITE;
          push_req.addr  = BUCKET_W'(cmd_q.group);
          push_req.wdata = commit_word;
        end
        default: begin
        end
      endcase
    end
  end

  assign push_valid = decide_write || new_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      issue_done_q  <= 1'b0;
    end else begin
      if (state_q inside {ENGINE_DISPATCH, ENGINE_COUNT_END, ENGINE_PREPARE}) begin
        issue_index_q <= '0;
        issue_done_q  <= 1'b0;
      end else if (issue) begin
        issue_index_q <= issue_index_q + 1'b1;
        issue_done_q  <= issue_last;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_index_q    <= '0;
      decide_index_q <= '0;
    end else begin
      if (state_q == ENGINE_DISPATCH) begin
        rsp_index_q <= '0;
      end else if (set_count_valid) begin
        rsp_index_q <= rsp_index_q + 1'b1;
      end
      if (state_q == ENGINE_PREPARE) begin
        decide_index_q <= '0;
      end else if (set_decide_valid) begin
        decide_index_q <= decide_index_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic [DRAIN_W-1:0] drain_q;
  logic               cmd_change;
  logic               add_fits;
  logic               remove_split;

  assign cmd_change = cmd_q.opcode inside {ECMP_ADD, ECMP_REMOVE, ECMP_REPLACE};
  assign add_fits     = (cmd_q.opcode == ECMP_ADD) && !set_member_found && (set_size != MEMBER_COUNT_W'(MAX_MEMBERS)) &&
      !set_overflow;
  assign remove_split = (cmd_q.opcode == ECMP_REMOVE) && set_member_found && (set_size != MEMBER_COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ENGINE_INIT;
      init_group_q     <= '0;
      engine_init_done <= 1'b0;
      cmd_q            <= '0;
      group_q          <= '0;
      class_q          <= '0;
      base_q           <= '0;
      code_q           <= ECMP_STS_OK;
      members_next_q   <= '0;
      drain_q          <= '0;
      engine_groups    <= '0;
    end else begin
      case (state_q)
        // Every group absent after reset
        ENGINE_INIT: begin
          if (new_push) begin
            init_group_q <= init_group_q + 1'b1;
            if (init_group_q == GROUP_W'(GROUPS - 1)) begin
              state_q <= ENGINE_INIT_WAIT;
            end
          end
        end
        ENGINE_INIT_WAIT: begin
          if (tokens_q == '0) begin
            engine_init_done <= 1'b1;
            state_q          <= ENGINE_IDLE;
          end
        end

        ENGINE_IDLE: begin
          if (cmd_engine_valid) begin
            cmd_q <= cmd_engine_cmd;
            if (cmd_engine_cmd.malformed) begin
              code_q  <= ECMP_STS_MALFORMED;
              state_q <= ENGINE_DONE;
            end else begin
              state_q <= ENGINE_GROUP_READ;
            end
          end
        end
        ENGINE_GROUP_READ: begin
          if (new_push) begin
            state_q <= ENGINE_GROUP_WAIT;
          end
        end
        ENGINE_GROUP_WAIT: begin
          if (rsp_valid_q) begin
            group_q <= rsp_group;
            class_q <= rsp_group.size_class;
            base_q  <= rsp_group.base;
            state_q <= ENGINE_DISPATCH;
          end
        end

        ENGINE_DISPATCH: begin
          code_q <= ECMP_STS_OK;
          if ((cmd_q.opcode == ECMP_CREATE) == group_q.active) begin
            code_q  <= group_q.active ? ECMP_STS_EXISTS : ECMP_STS_ABSENT;
            state_q <= ENGINE_DONE;
          end else begin
            case (cmd_q.opcode)
              ECMP_CREATE: begin
                class_q <= cmd_q.size_class;
                state_q <= ENGINE_ALLOC;
              end
              ECMP_DESTROY: begin
                members_next_q <= '0;
                state_q        <= ENGINE_COMMIT;
              end
              default: begin
                state_q <= ENGINE_COUNT;
              end
            endcase
          end
        end

        // CREATE
        ENGINE_ALLOC: begin
          if (region_engine_alloc_done) begin
            base_q         <= region_engine_alloc_base;
            members_next_q <= '0;
            if (region_engine_alloc_ok) begin
              state_q <= ENGINE_CLEAR;
            end else begin
              code_q  <= ECMP_STS_FULL;
              state_q <= ENGINE_DONE;
            end
          end
        end
        ENGINE_CLEAR: begin
          if (issue && issue_last) begin
            state_q <= ENGINE_COMMIT;
          end
        end

        // ADD, REMOVE and REPLACE
        ENGINE_COUNT: begin
          if (set_count_valid && (rsp_index_q == buckets - 1'b1)) begin
            state_q <= ENGINE_COUNT_END;
          end
        end
        ENGINE_COUNT_END: begin
          case (cmd_q.opcode)
            ECMP_ADD: begin
              members_next_q <= set_size + 1'b1;
              if (set_member_found) begin
                code_q  <= ECMP_STS_EXISTS;
                state_q <= ENGINE_DONE;
              end else if (set_size == MEMBER_COUNT_W'(MAX_MEMBERS) || set_overflow) begin
                code_q  <= ECMP_STS_LIMIT;
                state_q <= ENGINE_DONE;
              end else begin
                state_q <= ENGINE_DIVIDE;
              end
            end
            ECMP_REMOVE: begin
              members_next_q <= set_size - 1'b1;
              if (!set_member_found) begin
                code_q  <= ECMP_STS_ABSENT;
                state_q <= ENGINE_DONE;
              end else if (set_size == MEMBER_COUNT_W'(1)) begin
                state_q <= ENGINE_PREPARE;
              end else begin
                state_q <= ENGINE_DIVIDE;
              end
            end
            default: begin
              members_next_q <= set_size;
              if (!set_member_found) begin
                code_q  <= ECMP_STS_ABSENT;
                state_q <= ENGINE_DONE;
              end else if (set_new_found) begin
                code_q  <= ECMP_STS_EXISTS;
                state_q <= ENGINE_DONE;
              end else begin
                state_q <= ENGINE_PREPARE;
              end
            end
          endcase
        end
        ENGINE_DIVIDE: begin
          if (div_done) begin
            state_q <= ENGINE_RANK;
          end
        end
        ENGINE_RANK: begin
          if (rank_done) begin
            state_q <= ENGINE_PREPARE;
          end
        end
        ENGINE_PREPARE: begin
          state_q <= ENGINE_REWRITE;
        end
        ENGINE_REWRITE: begin
          if (set_decide_valid && (decide_index_q == buckets - 1'b1)) begin
            state_q <= (cmd_q.opcode == ECMP_REPLACE) ? ENGINE_FINISH : ENGINE_COMMIT;
          end
        end

        // Group word, then the last grant
        ENGINE_COMMIT: begin
          if (new_push) begin
            state_q <= ENGINE_FINISH;
          end
        end
        ENGINE_FINISH: begin
          if (tokens_q == '0) begin
            drain_q <= '0;
            state_q <= (cmd_q.opcode == ECMP_DESTROY) ? ENGINE_DRAIN : ENGINE_DONE;
          end
        end

        // DESTROY frees the region once lookups that read the old word are out
        ENGINE_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == DRAIN_W'(REGION_DRAIN_CYCLES - 1)) begin
            state_q <= ENGINE_FREE;
          end
        end
        ENGINE_FREE: begin
          state_q <= ENGINE_DONE;
        end

        ENGINE_DONE: begin
          if (code_q == ECMP_STS_OK) begin
            if (cmd_q.opcode == ECMP_CREATE) begin
              engine_groups <= engine_groups + 1'b1;
            end else if (cmd_q.opcode == ECMP_DESTROY) begin
              engine_groups <= engine_groups - 1'b1;
            end
          end
          state_q <= ENGINE_IDLE;
        end

        default: begin
          state_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Step strobes
  // ===========================================================================

  assign set_clear = state_q == ENGINE_DISPATCH;
  assign set_append = (state_q == ENGINE_COUNT_END) && add_fits;
  assign div_start = (state_q == ENGINE_COUNT_END) && (add_fits || remove_split);
  assign div_divisor = (cmd_q.opcode == ECMP_ADD) ? set_size + 1'b1 : set_size - 1'b1;
  assign rank_start = (state_q == ENGINE_DIVIDE) && div_done;
  assign set_prepare = state_q == ENGINE_PREPARE;

  assign engine_region_alloc_req = (state_q == ENGINE_DISPATCH) && (cmd_q.opcode == ECMP_CREATE) && !group_q.active;
  assign engine_region_alloc_class = cmd_q.size_class;
  assign engine_region_free_req = state_q == ENGINE_FREE;
  assign engine_region_free_base = group_q.base;
  assign engine_region_free_class = group_q.size_class;

  assign engine_cmd_done = state_q == ENGINE_DONE;
  assign engine_cmd_code = code_q;
  assign engine_busy = !(state_q inside {ENGINE_INIT, ENGINE_INIT_WAIT, ENGINE_IDLE});
  assign engine_rewrite = cmd_change && fe_maint_grant && maint_fe_want && (maint_fe_req.op == MAINT_BUCKET_WRITE);

  // Queue fill is held for the checker
  logic unused_queue;

  assign unused_queue = ^{push_ready, req_count};

endmodule
