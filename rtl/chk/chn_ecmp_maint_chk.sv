// =============================================================================
// chn_ecmp_maint_chk.sv : ECMP command unit and engine assertions
// =============================================================================

module chn_ecmp_maint_chk
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Streams
    input logic                                 cmd_tvalid,
    input logic                                 cmd_tready,
    input logic                                 sts_tvalid,
    input logic                                 sts_tready,
    input logic [               ECMP_STS_W-1:0] sts_tdata,
    input logic                                 sts_tlast,
    input logic                                 init_done,
    input logic [$clog2(CMD_QUEUE_DEPTH+1)-1:0] cmd_queue_count,

    // Table accesses
    input logic                                         maint_fe_want,
    input logic                                         fe_maint_grant,
    input maint_req_t                                   maint_fe_req,
    input logic                                         pipe_maint_rsp_valid,
    input logic                                         req_push_valid,
    input logic                                         req_push_ready,
    input maint_op_e                                    req_push_op,
    input logic       [$clog2(MAINT_QUEUE_DEPTH+1)-1:0] req_count,
    input logic       [$clog2(MAINT_QUEUE_DEPTH+1)-1:0] req_tokens,

    // Engine
    input engine_state_e                       state,
    input ecmp_opcode_e                        opcode,
    input ecmp_status_e                        code,
    input logic                                cmd_done,
    input logic          [GROUP_BUCKETS_W-1:0] buckets,

    // Working set
    input logic [   MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] set_count,
    input logic [   MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] set_target,
    input logic [   MAX_MEMBERS-1:0]                      set_below,
    input logic [   MAX_MEMBERS-1:0]                      set_receiver,
    input logic [MEMBER_COUNT_W-1:0]                      set_size,
    input logic                                           set_overflow,
    input logic                                           set_match_valid,
    input logic                                           set_is_remove,
    input logic                                           set_match_member,
    input logic                                           set_remove_last,

    // Regions
    input logic                    alloc_take,
    input logic                    free_req,
    input logic [UNIT_COUNT_W-1:0] free_units,
    input logic [       GROUP_W:0] groups,

    // Cover points
    input logic cmd_first_beat,
    input logic cmd_opcode_bad,
    input logic cmd_reserved_bad,
    input logic cmd_unused_bad,
    input logic cmd_group_bad,
    input logic cmd_buckets_bad,
    input logic cmd_member_bad,
    input logic cmd_last,
    input logic group_active,
    input logic set_member_found,
    input logic set_new_found
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned SINCE_W = 6;

  logic member_change;
  logic push_write;
  logic grant_read;
  logic grant_absent;
  // Only the active bit of a written group word is checked
  /* verilator lint_off UNUSEDSIGNAL */
  group_word_t grant_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wrote_q;
  logic [7:0] reads_out_q;
  logic [SINCE_W-1:0] since_absent_q;

  assign member_change = opcode inside {ECMP_ADD, ECMP_REMOVE, ECMP_REPLACE};
  assign push_write = req_push_valid && (req_push_op inside {MAINT_GROUP_WRITE, MAINT_BUCKET_WRITE});
  assign grant_read = maint_fe_want && fe_maint_grant && (maint_fe_req.op inside {MAINT_GROUP_READ, MAINT_BUCKET_READ});
  assign grant_word = group_word_t'(maint_fe_req.wdata);
  assign grant_absent = maint_fe_want && fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_WRITE) && !grant_word.active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_q        <= 1'b0;
      reads_out_q    <= '0;
      since_absent_q <= '0;
    end else begin
      if (state == ENGINE_IDLE) begin
        wrote_q <= 1'b0;
      end else if (push_write) begin
        wrote_q <= 1'b1;
      end
      reads_out_q <= reads_out_q + 8'(grant_read) - 8'(pipe_maint_rsp_valid);
      if (grant_absent) begin
        since_absent_q <= '0;
      end else if (since_absent_q != '1) begin
        since_absent_q <= since_absent_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Streams and command queue
  // ===========================================================================

  a_sts_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sts_tvalid && !sts_tready |=> sts_tvalid && $stable(sts_tdata))
  else $error("status beat changed before its transfer");

  a_sts_last :
  assert property (@(posedge clk) disable iff (!rst_n) sts_tvalid |-> sts_tlast)
  else $error("status beat without tlast");

  a_cmd_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_tready |-> $past(init_done))
  else $error("command ready before initialization");

  a_cmd_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_tready |-> 32'(cmd_queue_count) < CMD_QUEUE_DEPTH)
  else $error("command ready with a full queue");

  a_cmd_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cmd_queue_count) <= CMD_QUEUE_DEPTH)
  else $error("command queue overfilled");

  c_cmd_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && !cmd_tready && init_done);

  c_sts_held :
  cover property (@(posedge clk) disable iff (!rst_n) sts_tvalid && !sts_tready);

  // ===========================================================================
  // Access queue
  // ===========================================================================

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) maint_fe_want && !fe_maint_grant |=> maint_fe_want && $stable(
      maint_fe_req
  ))
  else $error("table access withdrawn or changed before its grant");

  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_push_valid |-> req_push_ready)
  else $error("push into a full access queue");

  a_req_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) req_count <= req_tokens && 32'(req_tokens) <= MAINT_QUEUE_DEPTH)
  else $error("access tokens out of range");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_maint_rsp_valid |-> reads_out_q != '0)
  else $error("read data without a read in flight");

  // ===========================================================================
  // Command sequencing
  // ===========================================================================

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) state == ENGINE_IDLE && $past(
      state == ENGINE_DONE
  ) |-> sts_tvalid)
  else $error("command finished without a status");

  a_start_after_status :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state == ENGINE_IDLE
  ) && state != ENGINE_IDLE |-> $past(
      !sts_tvalid
  ))
  else $error("command started while a status waits");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> !sts_tvalid)
  else $error("second status for one command");

  a_done_after_grants :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> req_tokens == '0 && !maint_fe_want)
  else $error("status before the last table access");

  a_write_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) push_write && member_change |-> state inside {ENGINE_REWRITE,
                                                                                                  ENGINE_COMMIT})
  else $error("member change wrote before its count pass decided");

  a_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done && code != ECMP_STS_OK |-> !wrote_q)
  else $error("refused command wrote a table");

  // ===========================================================================
  // Rebalance
  // ===========================================================================

  logic [GROUP_BUCKETS_W+MEMBER_INDEX_W-1:0] target_sum;
  logic                                      counts_met;

  always_comb begin
    target_sum = '0;
    counts_met = 1'b1;
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      target_sum = target_sum + (GROUP_BUCKETS_W + MEMBER_INDEX_W)'(set_target[entry]);
      if (set_count[entry] != set_target[entry]) begin
        counts_met = 1'b0;
      end
    end
  end

  a_targets_sum :
  assert property (@(posedge clk) disable iff (!rst_n) state == ENGINE_REWRITE && $past(
      state == ENGINE_PREPARE
  ) && (opcode == ECMP_ADD || (opcode == ECMP_REMOVE && set_size != 1)) |-> target_sum ==
      (GROUP_BUCKETS_W + MEMBER_INDEX_W)'(buckets))
  else $error("targets do not sum to the group's buckets");

  a_counts_met :
  assert property (@(posedge clk) disable iff (!rst_n) state == ENGINE_COMMIT && $past(
      state == ENGINE_REWRITE
  ) && opcode inside {ECMP_ADD, ECMP_REMOVE} |-> counts_met)
  else $error("a count differs from its target after the rewrite pass");

  a_receiver :
  assert property (@(posedge clk) disable iff (!rst_n) set_match_valid && set_is_remove && set_match_member &&
      !set_remove_last |-> set_below != '0 && set_receiver == (set_below & (~set_below + 1'b1)))
  else $error("bucket of a removed member found no receiver, or not the lowest one below its target");

  a_set_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !set_overflow)
  else $error("working set overflowed");

  c_remove_split :
  cover property (@(posedge clk) disable iff (!rst_n) state == ENGINE_COMMIT && opcode == ECMP_REMOVE &&
      set_size == MEMBER_COUNT_W'(MAX_MEMBERS));

  c_add_limit :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_done && opcode == ECMP_ADD && code == ECMP_STS_LIMIT);

  c_remove_last :
  cover property (@(posedge clk) disable iff (!rst_n) state == ENGINE_COMMIT && opcode == ECMP_REMOVE &&
      set_size == MEMBER_COUNT_W'(1));

  // ===========================================================================
  // Regions
  // ===========================================================================

  a_free_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) free_req |-> 32'(since_absent_q) >= REGION_DRAIN_CYCLES)
  else $error("region freed while a lookup may still read it");

  a_alloc_or_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_take && free_req))
  else $error("region taken and freed in one cycle");

  a_free_units :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_units) <= UNITS)
  else $error("free unit count past the table");

  a_groups :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(groups) <= GROUPS)
  else $error("active group count past the table");

  c_create_full :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_done && opcode == ECMP_CREATE && code == ECMP_STS_FULL);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic ok_done;
  logic group_refused;
  logic count_decided;
  logic cmd_ready_seen_q;

  assign ok_done       = cmd_done && code == ECMP_STS_OK;
  assign group_refused = state == ENGINE_DISPATCH && (opcode == ECMP_CREATE) == group_active;
  assign count_decided = state == ENGINE_COUNT_END;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_seen_q <= 1'b0;
    end else if (cmd_tready) begin
      cmd_ready_seen_q <= 1'b1;
    end
  end

  // Commands that succeed
  c_create_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_done && opcode == ECMP_CREATE);

  c_destroy_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_done && opcode == ECMP_DESTROY);

  c_add_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_done && opcode == ECMP_ADD);

  c_remove_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_done && opcode == ECMP_REMOVE);

  c_replace_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_done && opcode == ECMP_REPLACE);

  // Refusals on the group word
  c_create_exists :
  cover property (@(posedge clk) disable iff (!rst_n) group_refused && opcode == ECMP_CREATE);

  c_destroy_absent :
  cover property (@(posedge clk) disable iff (!rst_n) group_refused && opcode == ECMP_DESTROY);

  c_add_group_absent :
  cover property (@(posedge clk) disable iff (!rst_n) group_refused && opcode == ECMP_ADD);

  c_remove_group_absent :
  cover property (@(posedge clk) disable iff (!rst_n) group_refused && opcode == ECMP_REMOVE);

  c_replace_group_absent :
  cover property (@(posedge clk) disable iff (!rst_n) group_refused && opcode == ECMP_REPLACE);

  // Refusals of the count pass
  c_add_member_exists :
  cover property (@(posedge clk) disable iff (!rst_n) count_decided && opcode == ECMP_ADD && set_member_found);

  c_remove_member_absent :
  cover property (@(posedge clk) disable iff (!rst_n) count_decided && opcode == ECMP_REMOVE && !set_member_found);

  c_replace_member_absent :
  cover property (@(posedge clk) disable iff (!rst_n) count_decided && opcode == ECMP_REPLACE && !set_member_found);

  c_replace_new_exists :
  cover property (@(posedge clk) disable iff (!rst_n) count_decided && opcode == ECMP_REPLACE && set_member_found &&
      set_new_found);

  // Malformed commands, one reason at a time
  c_malformed_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_opcode_bad);

  c_malformed_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_reserved_bad);

  c_malformed_unused :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_unused_bad && !cmd_opcode_bad);

  c_malformed_group :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_group_bad);

  c_malformed_buckets :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_buckets_bad);

  c_malformed_member :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && cmd_member_bad);

  c_malformed_frame :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_first_beat && !cmd_last);

  c_malformed_status :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_done && code == ECMP_STS_MALFORMED);

  // Region release after the drain
  c_region_free :
  cover property (@(posedge clk) disable iff (!rst_n) free_req);

  // Reset points
  c_cmd_first_ready :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && cmd_tready && !cmd_ready_seen_q);

  // No disable condition, because these covers watch the reset itself
  c_reset_mid_command :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(state > ENGINE_IDLE));

  c_reset_status_held :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(sts_tvalid && !sts_tready));

  /* verilator lint_on SYNCASYNCNET */

endmodule
