// =============================================================================
// chn_ecmp_fe_chk.sv : resolver front end handshake and slot checks
// =============================================================================

module chn_ecmp_fe_chk
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned CREDITS    = ECMP_CREDITS,
    parameter int unsigned WAIT_BOUND = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [ECMP_PORTS-1:0]                 lookup_req_valid,
    input logic [ECMP_PORTS-1:0]                 lookup_req_ready,
    input logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_req_nh,
    input logic [ECMP_PORTS-1:0][    HASH_W-1:0] lookup_req_hash,
    input logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_req_tag,
    input logic [ECMP_PORTS-1:0]                 lookup_credit_return,

    input logic [  ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] cfg_port_weight,
    input logic [ECMP_SHARE_W-1:0]                    cfg_maint_share,
    input logic                                       maint_fe_want,
    input logic                                       fe_maint_grant,
    input logic                                       slot_valid,
    input logic [  ECMP_PORTS-1:0]                    fe_regs_accept,

    input logic                                                  run_q,
    input logic [ECMP_PORTS-1:0]                                 port_in_valid,
    input logic [ECMP_PORTS-1:0][$clog2(ECMP_QUEUE_DEPTH+1)-1:0] port_held_count,
    input logic [ECMP_PORTS-1:0]                                 queue_push_ready,
    input logic [ECMP_PORTS-1:0][$clog2(ECMP_QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [ECMP_PORTS-1:0]                                 port_eligible,
    input logic [ECMP_PORTS-1:0]                                 arb_grant_onehot,
    input logic [ECMP_PORTS-1:0][         $clog2(CREDITS+1)-1:0] credit_count
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned COUNT_W = $clog2(ECMP_QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam logic [COUNT_W-1:0] PORT_FULL = COUNT_W'(ECMP_QUEUE_DEPTH);
  localparam int unsigned SHARE_BOUND = 2 ** ECMP_SHARE_W;

  logic weights_equal;

  always_comb begin
    weights_equal = 1'b1;
    for (int p = 1; p < ECMP_PORTS; p++) begin
      if (cfg_port_weight[p] != cfg_port_weight[0]) begin
        weights_equal = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Per-port checks
  // ===========================================================================

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_port

    // Client must hold a refused request unchanged
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid[p] && !lookup_req_ready[p] |=>
        lookup_req_valid[p] && $stable(
        lookup_req_nh[p]
    ) && $stable(
        lookup_req_hash[p]
    ) && $stable(
        lookup_req_tag[p]
    ))
    else $error("port %0d: request changed while not ready", p);

    // Input register and queue
    a_port_bound :
    assert property (@(posedge clk) disable iff (!rst_n) port_held_count[p] <= PORT_FULL)
    else $error("port %0d: more requests held than the queue depth", p);

    a_port_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_held_count[p] == queue_count[p] + COUNT_W'(port_in_valid[p]))
    else $error("port %0d: held count differs from queue and input register", p);

    a_in_push :
    assert property (@(posedge clk) disable iff (!rst_n) port_in_valid[p] |-> queue_push_ready[p])
    else $error("port %0d: input register pushed into a full queue", p);

    a_in_capture :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_req_valid[p] && lookup_req_ready[p] |=> port_in_valid[p])
    else $error("port %0d: transfer not captured", p);

    a_ready_room :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_req_ready[p] |-> run_q && port_held_count[p] != PORT_FULL)
    else $error("port %0d: ready without room or before initialization", p);

    a_ready_given :
    assert property (@(posedge clk) disable iff (!rst_n) run_q && port_held_count[p] != PORT_FULL |-> lookup_req_ready[p])
    else $error("port %0d: ready low with room in the port", p);

    a_queue_pop :
    assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot[p] |-> queue_count[p] != '0)
    else $error("port %0d: grant from an empty queue", p);

    // Credits
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credit_count[p] <= CREDIT_W'(CREDITS))
    else $error("port %0d: credits above reset value", p);

    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_credit_return[p] |-> credit_count[p] != CREDIT_W'(CREDITS) || arb_grant_onehot[p])
    else $error("port %0d: client returned a credit it did not hold", p);

    a_credit_grant :
    assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot[p] |-> credit_count[p] != '0)
    else $error("port %0d: grant without a credit", p);

    a_weight_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_port_weight[p] != '0)
    else $error("port %0d: weight 0", p);

    // Arbiter progress at equal weights and the default share
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !weights_equal ||
                                                  cfg_maint_share < ECMP_SHARE_W'(DEFAULT_MAINT_SHARE))
      port_eligible[p] |-> ##[0:WAIT_BOUND] arb_grant_onehot[p])
    else $error("port %0d: eligible for more than %0d cycles", p, WAIT_BOUND);
  end

  // ===========================================================================
  // Slot checks
  // ===========================================================================

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fe_maint_grant, arb_grant_onehot}))
  else $error("more than one slot granted in a cycle");

  a_maint_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) fe_maint_grant |-> maint_fe_want)
  else $error("maintenance slot granted without a request");

  a_maint_held :
  assert property (@(posedge clk) disable iff (!rst_n) maint_fe_want && !fe_maint_grant |=> maint_fe_want)
  else $error("maintenance request withdrawn before its grant");

  a_maint_idle :
  assert property (@(posedge clk) disable iff (!rst_n) maint_fe_want && port_eligible == '0 |-> fe_maint_grant)
  else $error("idle slot not given to the engine");

  a_maint_bound :
  assert property (@(posedge clk) disable iff (!rst_n) maint_fe_want |-> ##[0:SHARE_BOUND] fe_maint_grant)
  else $error("engine waited more than %0d cycles for a slot", SHARE_BOUND);

  a_run_first :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot != '0 |-> run_q)
  else $error("lookup granted before initialization");

  a_lookup_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid == $past(arb_grant_onehot != '0))
  else $error("slot register differs from the grant");

  a_accept_event :
  assert property (@(posedge clk) disable iff (!rst_n) fe_regs_accept == arb_grant_onehot)
  else $error("accept event differs from the grant");

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic any_queue_full;
  logic any_credits_out;
  logic any_queued;
  logic lookup_ready_seen_q;

  always_comb begin
    any_queue_full  = 1'b0;
    any_credits_out = 1'b0;
    any_queued      = 1'b0;
    for (int p = 0; p < ECMP_PORTS; p++) begin
      any_queue_full |= queue_count[p] == PORT_FULL;
      any_credits_out |= (queue_count[p] != '0) && (credit_count[p] == '0);
      any_queued |= queue_count[p] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ready_seen_q <= 1'b0;
    end else if (lookup_req_ready != '0) begin
      lookup_ready_seen_q <= 1'b1;
    end
  end

  c_lookup_req_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) run_q && (lookup_req_valid & ~lookup_req_ready) != '0);

  c_port_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) any_queue_full);

  c_credits_out :
  cover property (@(posedge clk) disable iff (!rst_n) any_credits_out);

  c_weighted_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) port_eligible == '1 && !weights_equal);

  c_maint_slot_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) fe_maint_grant && port_eligible == '1);

  c_lookup_first_ready :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_req_valid & lookup_req_ready) != '0 && !lookup_ready_seen_q);

  // No disable condition, because the cover watches the reset itself
  c_reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(any_queued));

  /* verilator lint_on SYNCASYNCNET */

endmodule
