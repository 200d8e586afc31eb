// =============================================================================
// chn_lpm6_update_chk.sv : IPv6 update processor assertions
// =============================================================================

module chn_lpm6_update_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned IMM_DEPTH = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input logic                                cmd_tvalid,
    input logic                                cmd_tready,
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
    input logic      [$clog2(IMM_DEPTH+1)-1:0] imm_count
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

  /* verilator lint_on SYNCASYNCNET */

endmodule
