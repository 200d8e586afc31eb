// =============================================================================
// chn_update_chk.sv : update processor stream and sequencing assertions
// =============================================================================

module chn_update_chk
  import chn_pkg::STS_OK;
  import chn_pkg::STS_QUOTA;
  import chn_pkg::STS_FULL;
  import chn_pkg::STS_MALFORMED;
  import chn_pkg::status_e;
  import chn_pkg::sts_beat_t;
#(
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned IMM_DEPTH = 4,
    parameter int unsigned ADDR_W    = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W     = chn_pkg::LEN_W,
    parameter int unsigned CMD_BEATS = 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input logic                                cmd_tvalid,
    input logic                                cmd_tready,
    // Read only by the IPv6 engine's cover points
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                cmd_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                sts_tvalid,
    input logic                                sts_tready,
    input sts_beat_t                           sts_tdata,
    input logic                                sts_tlast,
    input logic                                upd_delta_dec_valid,
    input logic                                delta_upd_dec_done,
    input logic                                delta_upd_dec_ok,
    input logic                                delta_upd_dec_charge,
    input logic                                upd_delta_commit,
    input logic                                upd_delta_cancel,
    input logic                                upd_alloc_charge_valid,
    input logic                                alloc_upd_charge_done,
    input logic                                out_dec_ok_q,
    input logic      [            NUM_VRF-1:0] queue_push,
    input logic      [            NUM_VRF-1:0] queue_room,
    input logic                                imm_push,
    input logic                                imm_pop,
    input logic      [$clog2(IMM_DEPTH+1)-1:0] imm_count,
    input logic                                parse_valid,
    input logic                                parse_malformed,
    input logic                                cmd_room,
    input logic                                frame_valid,
    input logic                                frame_whole,
    input logic                                opcode_bad,
    input logic                                len_bad,
    input logic                                prefix_bad,
    input logic                                vrf_bad,
    input logic                                fallback_bad,
    input logic      [                    2:0] dec_state,
    input status_e                             alloc_upd_charge_code,
    input logic                                dec_del,
    input logic      [              LEN_W-1:0] dec_len
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  logic decision_open_q;
  logic charge_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_open_q <= 1'b0;
      charge_open_q   <= 1'b0;
    end else begin
      if (upd_delta_dec_valid) begin
        decision_open_q <= 1'b1;
      end else if ((delta_upd_dec_done && !delta_upd_dec_ok) || upd_delta_commit || upd_delta_cancel) begin
        decision_open_q <= 1'b0;
      end
      if (upd_alloc_charge_valid) begin
        charge_open_q <= 1'b1;
      end else if (alloc_upd_charge_done) begin
        charge_open_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Streams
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

  c_cmd_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && !cmd_tready && $past(init_done));

  c_sts_held :
  cover property (@(posedge clk) disable iff (!rst_n) sts_tvalid && !sts_tready);

  // ===========================================================================
  // Queues
  // ===========================================================================

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & ~queue_room) == '0)
  else $error("push into a full VRF queue");

  a_imm_room :
  assert property (@(posedge clk) disable iff (!rst_n) imm_push && !imm_pop |-> 32'(imm_count) < IMM_DEPTH)
  else $error("immediate answer lost");

  // ===========================================================================
  // Decision sequencing
  // ===========================================================================

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) upd_delta_dec_valid |-> !decision_open_q)
  else $error("second decision while one is open");

  a_charge_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) upd_alloc_charge_valid |-> $past(
      delta_upd_dec_done && delta_upd_dec_ok && delta_upd_dec_charge
  ))
  else $error("charge request without a decision asking for it");

  a_one_charge :
  assert property (@(posedge clk) disable iff (!rst_n) upd_alloc_charge_valid |-> !charge_open_q)
  else $error("second charge request while one is open");

  a_commit_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) upd_delta_commit |-> $past(
      sts_tvalid && sts_tready && out_dec_ok_q
  ) && $past(
      sts_tdata.code == STS_OK
  ))
  else $error("commit without an ok status transfer");

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // Decision state that asks for the status stream, as encoded by the unit
  localparam logic [2:0] DEC_STATUS = 3'd4;

  logic    sts_xfer;
  status_e sts_code;
  logic    ready_seen_q;

  assign sts_xfer = sts_tvalid && sts_tready;
  assign sts_code = sts_tdata.code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
    end else if (cmd_tready) begin
      ready_seen_q <= 1'b1;
    end
  end

  // Status codes
  c_sts_ok :
  cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_OK);

  c_sts_quota :
  cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_QUOTA);

  c_sts_full :
  cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_FULL);

  c_sts_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_MALFORMED);

  // Commits by kind
  c_commit_add :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && !dec_del && dec_len != '0);

  c_commit_delete :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && dec_del && dec_len != '0);

  c_commit_default_add :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && !dec_del && dec_len == '0);

  c_commit_default_delete :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && dec_del && dec_len == '0);

  c_commit_long :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && dec_len inside {[1 : 9]});

  c_commit_host :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && 32'(dec_len) == ADDR_W);

  // Refusals and where they are decided
  c_full_vrf_queue :
  cover property (@(posedge clk) disable iff (!rst_n) parse_valid && !parse_malformed && !cmd_room);

  c_full_memory :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_upd_charge_done && alloc_upd_charge_code == STS_FULL);

  c_quota_memory :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_upd_charge_done && alloc_upd_charge_code == STS_QUOTA);

  // Malformed commands, one reason at a time
  c_malformed_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && opcode_bad);

  c_malformed_len :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && len_bad && !opcode_bad);

  c_malformed_prefix :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && prefix_bad && !len_bad && !opcode_bad);

  c_malformed_vrf :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && vrf_bad && !opcode_bad);

  c_malformed_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && fallback_bad && !vrf_bad && !len_bad);

  c_malformed_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_whole);

  // Immediate answer and decided status wanting the stream together
  c_imm_beside_decision :
  cover property (@(posedge clk) disable iff (!rst_n) imm_count != '0 && dec_state == DEC_STATUS);

  // Reset points
  c_cmd_first_ready :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && cmd_tready && !ready_seen_q);

  // No disable condition, because these covers watch the reset itself
  c_reset_mid_command :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(dec_state != '0));

  c_reset_status_held :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(sts_tvalid && !sts_tready));

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Only the IPv6 engine's instance has two-beat frames, so the IPv4 runs
  // carry none of these points. Each one names its engine in the report.
  if (CMD_BEATS == 2) begin : g_lpm6
    logic [1:0] frame_beats_q;
    logic       frame_end;

    assign frame_end = cmd_tvalid && cmd_tready && cmd_tlast;

    // Beats before the last one of the frame, held at 2
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_beats_q <= '0;
      end else if (cmd_tvalid && cmd_tready) begin
        if (cmd_tlast) begin
          frame_beats_q <= '0;
        end else if (frame_beats_q != 2'd2) begin
          frame_beats_q <= frame_beats_q + 2'd1;
        end
      end
    end

    // Statuses
    c6_sts_ok :
    cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_OK);

    c6_sts_quota :
    cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_QUOTA);

    c6_sts_full :
    cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_FULL);

    c6_sts_malformed :
    cover property (@(posedge clk) disable iff (!rst_n) sts_xfer && sts_code == STS_MALFORMED);

    // Frames of one beat and of more than two
    c6_frame_one_beat :
    cover property (@(posedge clk) disable iff (!rst_n) frame_end && frame_beats_q == 2'd0);

    c6_frame_long :
    cover property (@(posedge clk) disable iff (!rst_n) frame_end && frame_beats_q == 2'd2);

    // Malformed two-beat frames, one reason at a time
    c6_malformed_opcode :
    cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_whole && opcode_bad);

    c6_malformed_len :
    cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_whole && len_bad && !opcode_bad);

    c6_malformed_prefix :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_valid && frame_whole && prefix_bad && !len_bad && !opcode_bad);

    c6_malformed_vrf :
    cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_whole && vrf_bad && !opcode_bad);

    c6_malformed_fallback :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_valid && frame_whole && fallback_bad && !vrf_bad && !len_bad);

    c6_malformed_frame :
    cover property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_whole);

    // A /128 commits
    c6_commit_host :
    cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && 32'(dec_len) == ADDR_W);

    // Refusals, each where it is decided
    c6_full_vrf_queue :
    cover property (@(posedge clk) disable iff (!rst_n) parse_valid && !parse_malformed && !cmd_room);

    c6_full_memory :
    cover property (@(posedge clk) disable iff (!rst_n) alloc_upd_charge_done && alloc_upd_charge_code == STS_FULL);

    c6_quota_memory :
    cover property (@(posedge clk) disable iff (!rst_n) alloc_upd_charge_done && alloc_upd_charge_code == STS_QUOTA);

    // Backpressure and reset points
    c6_cmd_stalled :
    cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && !cmd_tready && $past(init_done));

    c6_sts_held :
    cover property (@(posedge clk) disable iff (!rst_n) sts_tvalid && !sts_tready);

    c6_cmd_first_ready :
    cover property (@(posedge clk) disable iff (!rst_n) cmd_tvalid && cmd_tready && !ready_seen_q);

    c6_reset_mid_command :
    cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(dec_state != '0));

    c6_reset_status_held :
    cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(sts_tvalid && !sts_tready));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
