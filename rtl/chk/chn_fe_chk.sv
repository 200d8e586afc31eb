// =============================================================================
// chn_fe_chk.sv : front end handshake, credit and arbiter checks
// =============================================================================

module chn_fe_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 4,
    parameter bit          RPF           = 1'b0,
    parameter int unsigned CREDITS       = DEFAULT_CREDITS,
    parameter int unsigned WAIT_BOUND    = 8,
    parameter int unsigned LOOKUP_ADDR_W = ADDR_W,
    parameter int unsigned MERGE_SHARE_W = SHARE_W,
    parameter int unsigned SLOT_W        = $bits(slot_t),
    // The slot has the source-lookup fields, laid out as in slot_t
    parameter bit          SOURCE_FIELDS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [NUM_PORTS-1:0]                    lookup_req_valid,
    input logic [NUM_PORTS-1:0]                    lookup_req_ready,
    input logic [NUM_PORTS-1:0][        VRF_W-1:0] lookup_req_vrf,
    input logic [NUM_PORTS-1:0][LOOKUP_ADDR_W-1:0] lookup_req_addr,
    input logic [NUM_PORTS-1:0][LOOKUP_ADDR_W-1:0] lookup_req_src,
    input logic [NUM_PORTS-1:0][    IN_PORT_W-1:0] lookup_req_in_port,
    input logic [NUM_PORTS-1:0][        TAG_W-1:0] lookup_req_tag,
    input logic [NUM_PORTS-1:0]                    lookup_credit_return,

    input logic [    MAX_PORTS-1:0][WEIGHT_W-1:0] cfg_port_weight,
    input logic [MERGE_SHARE_W-1:0]               cfg_merge_share,
    input logic                                   merge_fe_want,
    input logic                                   fe_merge_grant,
    input logic                                   slot_valid,
    input logic                                   slot_token,
    // Lookup fields are checked only where the slot has the source fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       SLOT_W-1:0]               fe_slot_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    MAX_PORTS-1:0]               fe_regs_accept,

    input logic                                        run_q,
    input logic [NUM_PORTS-1:0]                        req_in_valid_q,
    input logic [NUM_PORTS-1:0][        $clog2(9)-1:0] port_count_q,
    input logic [NUM_PORTS-1:0]                        queue_push_ready,
    input logic [NUM_PORTS-1:0]                        port_eligible,
    input logic [NUM_PORTS-1:0]                        arb_grant_onehot,
    input logic [NUM_PORTS-1:0][        $clog2(9)-1:0] queue_count,
    input logic [NUM_PORTS-1:0][$clog2(CREDITS+1)-1:0] credit_q
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] PORT_FULL = COUNT_W'(QUEUE_DEPTH);

  logic weights_equal;
  logic share_default;

  always_comb begin
    weights_equal = 1'b1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (cfg_port_weight[p] != cfg_port_weight[0]) begin
        weights_equal = 1'b0;
      end
    end
  end

  assign share_default = cfg_merge_share >= MERGE_SHARE_W'(DEFAULT_MERGE_SHARE);

  // ===========================================================================
  // Per-port checks
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // Client must hold a refused request unchanged
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid[p] && !lookup_req_ready[p] |=>
        lookup_req_valid[p] && $stable(
        lookup_req_vrf[p]
    ) && $stable(
        lookup_req_addr[p]
    ) && $stable(
        lookup_req_src[p]
    ) && $stable(
        lookup_req_in_port[p]
    ) && $stable(
        lookup_req_tag[p]
    ))
    else $error("port %0d: request changed while not ready", p);

    // Queue bounds
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[p] <= ($clog2(9))'(QUEUE_DEPTH))
    else $error("port %0d: queue count above depth", p);

    a_queue_ready :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_req_ready[p] |-> queue_count[p] != ($clog2(
        9
    ))'(QUEUE_DEPTH))
    else $error("port %0d: ready with a full queue", p);

    // Input register
    a_port_bound :
    assert property (@(posedge clk) disable iff (!rst_n) port_count_q[p] <= PORT_FULL)
    else $error("port %0d: more requests held than the queue depth", p);

    a_port_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_count_q[p] == queue_count[p] + COUNT_W'(req_in_valid_q[p]))
    else $error("port %0d: held count differs from queue and input register", p);

    a_in_push :
    assert property (@(posedge clk) disable iff (!rst_n) req_in_valid_q[p] |-> queue_push_ready[p])
    else $error("port %0d: input register pushed into a full queue", p);

    a_in_capture :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid[p] && lookup_req_ready[p] |=> req_in_valid_q[p])
    else $error("port %0d: transfer not captured", p);

    a_ready_room :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_req_ready[p] |-> run_q && port_count_q[p] != PORT_FULL)
    else $error("port %0d: ready without room or before initialization", p);

    a_ready_given :
    assert property (@(posedge clk) disable iff (!rst_n) run_q && port_count_q[p] != PORT_FULL |-> lookup_req_ready[p])
    else $error("port %0d: ready low with room in the port", p);

    a_queue_pop :
    assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot[p] |-> queue_count[p] != '0)
    else $error("port %0d: grant from an empty queue", p);

    // Credits
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[p] <= ($clog2(CREDITS + 1))'(CREDITS))
    else $error("port %0d: credits above reset value", p);

    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_credit_return[p] |-> credit_q[p] != ($clog2(
        CREDITS + 1
    ))'(CREDITS) || arb_grant_onehot[p])
    else $error("port %0d: client returned a credit it did not hold", p);

    a_credit_grant :
    assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot[p] |-> credit_q[p] != '0 && run_q)
    else $error("port %0d: grant without a credit or before initialization", p);

    a_weight_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_port_weight[p] != '0)
    else $error("port %0d: weight 0", p);

    // Arbiter progress at equal weights and the default merge share
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !weights_equal || !share_default)
      port_eligible[p] |-> ##[0:WAIT_BOUND] arb_grant_onehot[p])
    else $error("port %0d: eligible for more than %0d cycles", p, WAIT_BOUND);
  end

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> lookup_req_ready == '0)
  else $error("lookup ready before initialization finished");

  // ===========================================================================
  // Slot checks
  // ===========================================================================

  logic grant_any;

  assign grant_any = arb_grant_onehot != '0;

  // The second lookup of an rpf2 pair takes the slot after its grant's own
  a_slot_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid == ($past(
      grant_any
  ) || (RPF && $past(
      grant_any, 2
  ))) && slot_token == $past(
      fe_merge_grant
  ))
  else $error("slot does not follow the grants of the cycles before");

  a_accept_event :
  assert property (@(posedge clk) disable iff (!rst_n) fe_regs_accept == MAX_PORTS'($past(arb_grant_onehot)))
  else $error("accept counter event does not follow the grant");

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fe_merge_grant, arb_grant_onehot}
  ) && !(slot_valid && slot_token))
  else $error("more than one slot granted in a cycle");

  a_token_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) fe_merge_grant |-> merge_fe_want)
  else $error("merge token granted without a request");

  a_token_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fe_merge_grant |=> slot_token && !slot_valid)
  else $error("merge grant not followed by a token slot");

  a_lookup_slot :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant_onehot != '0 |=> slot_valid)
  else $error("lookup grant not followed by a slot");

  if (RPF) begin : g_pair
    // Each check reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = slot_t'(fe_slot_s1);

    a_pair_second :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid && slot.src |=> slot_valid && !slot.src && $stable(
        slot.port
    ) && $stable(
        slot.vrf
    ) && $stable(
        slot.vrf_en
    ) && $stable(
        slot.tag
    ) && $stable(
        slot.in_port
    ))
    else $error("rpf2 pair split");

    a_pair_first :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid && !slot.src |-> $past(slot_valid && slot.src))
    else $error("destination lookup without its source lookup");

    a_pair_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      arb_grant_onehot != '0 |=> arb_grant_onehot == '0 && !fe_merge_grant)
    else $error("grant inside an rpf2 pair");
  end else if (SOURCE_FIELDS) begin : g_single
    // Each check reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = slot_t'(fe_slot_s1);

    a_no_src :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> !slot.src)
    else $error("source lookup in the lpm4 build");
  end

  // ===========================================================================
  // Merge token wait
  // ===========================================================================

  // The merge engine waits at most one share period for its slot, and one
  // cycle more where the period ends on the second slot of an rpf2 pair. A
  // share written during the wait can shorten the period but not the count
  // already made, so the bound is the largest share seen since the wait began.
  int unsigned want_wait;
  int unsigned share_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_wait   <= 0;
      share_bound <= 0;
    end else if (!run_q || !merge_fe_want || fe_merge_grant) begin
      want_wait   <= 0;
      share_bound <= int'(cfg_merge_share);
    end else begin
      want_wait   <= want_wait + 1;
      share_bound <= (int'(cfg_merge_share) > share_bound) ? int'(cfg_merge_share) : share_bound;
    end
  end

  a_merge_progress :
  assert property (@(posedge clk) disable iff (!rst_n) want_wait <= share_bound + 1)
  else $error("merge engine waited %0d cycles for a token slot, over %0d", want_wait, share_bound + 1);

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
    for (int p = 0; p < NUM_PORTS; p++) begin
      any_queue_full |= queue_count[p] == PORT_FULL;
      any_credits_out |= (queue_count[p] != '0) && (credit_q[p] == '0);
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

  c_merge_slot_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) fe_merge_grant && port_eligible == '1);

  c_lookup_first_ready :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_req_valid & lookup_req_ready) != '0 && !lookup_ready_seen_q);

  // No disable condition, because the cover watches the reset itself
  c_reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(any_queued));

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Only the IPv6 engine's front end takes 128-bit addresses, so the IPv4 runs
  // carry none of these points
  if (LOOKUP_ADDR_W == 128) begin : g_lpm6
    c6_lookup_req_stalled :
    cover property (@(posedge clk) disable iff (!rst_n) run_q && (lookup_req_valid & ~lookup_req_ready) != '0);

    c6_port_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n) any_queue_full);

    c6_credits_out :
    cover property (@(posedge clk) disable iff (!rst_n) any_credits_out);

    c6_merge_slot_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) fe_merge_grant && port_eligible == '1);

    c6_lookup_first_ready :
    cover property (@(posedge clk) disable iff (!rst_n)
      (lookup_req_valid & lookup_req_ready) != '0 && !lookup_ready_seen_q);

    c6_reset_mid_traffic :
    cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(any_queued));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
