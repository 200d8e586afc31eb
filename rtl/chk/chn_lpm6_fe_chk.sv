// =============================================================================
// chn_lpm6_fe_chk.sv : IPv6 front end handshake, queue and credit checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lpm6_fe_chk
  import chn_pkg::VRF_W;
  import chn_pkg::TAG_W;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned CREDITS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [L6_PORTS-1:0]                lookup_req_valid,
    input logic [L6_PORTS-1:0]                lookup_req_ready,
    input logic [L6_PORTS-1:0][    VRF_W-1:0] lookup_req_vrf,
    input logic [L6_PORTS-1:0][L6_ADDR_W-1:0] lookup_req_addr,
    input logic [L6_PORTS-1:0][    TAG_W-1:0] lookup_req_tag,

    input logic     [L6_SHARE_W-1:0] cfg_merge_share,
    input logic                      merge_fe_want,
    input logic                      fe_merge_grant,
    input l6_slot_t                  fe_slot_s1,
    input logic     [  L6_PORTS-1:0] fe_regs_accept,

    input logic                                         run_q,
    input logic [L6_PORTS-1:0]                          port_in_valid,
    input logic [L6_PORTS-1:0]                          queue_push_ready,
    input logic [L6_PORTS-1:0]                          arb_grant_onehot,
    input logic [L6_PORTS-1:0][$clog2(CREDITS + 1)-1:0] credit_count
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_port
    // Client must hold a refused request unchanged
    a_req_hold :
    assert property (lookup_req_valid[p] && !lookup_req_ready[p] |=> lookup_req_valid[p] && $stable(
        lookup_req_vrf[p]
    ) && $stable(
        lookup_req_addr[p]
    ) && $stable(
        lookup_req_tag[p]
    ))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d request changed or dropped while refused", p);
    end

    a_queue_room :
    assert property (port_in_valid[p] |-> queue_push_ready[p])
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d queue full when a request arrived", p);
    end

    a_credit_bound :
    assert property (credit_count[p] <= ($clog2(CREDITS + 1))'(CREDITS))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d holds more than %0d credits", p, CREDITS);
    end

    a_grant_with_credit :
    assert property (arb_grant_onehot[p] |-> credit_count[p] != '0 && run_q)
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d granted without a credit or before initialization", p);
    end
  end

  a_ready_after_init :
  assert property (!init_done |-> lookup_req_ready == '0)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("lookup ready before initialization finished");
  end

  // ===========================================================================
  // Slots and merge tokens
  // ===========================================================================

  a_one_grant :
  assert property ($onehot0(arb_grant_onehot) && !(fe_merge_grant && arb_grant_onehot != '0))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("more than one grant in a slot");
  end

  a_slot_follows_grant :
  assert property (fe_slot_s1.valid == $past(arb_grant_onehot != '0) && fe_slot_s1.token == $past(fe_merge_grant))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("slot does not follow the grant of the cycle before");
  end

  a_accept_event :
  assert property (fe_regs_accept == $past(arb_grant_onehot))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("accept counter event does not follow the grant");
  end

  a_grant_when_wanted :
  assert property (fe_merge_grant |-> merge_fe_want)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("merge token granted without a request");
  end

  // The merge engine waits at most one share period for its slot. A share
  // written during the wait can shorten the period but not the count already
  // made, so the bound is the largest share seen since the wait began.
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
  assert property (want_wait <= share_bound + 1)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("merge engine waited %0d cycles for a token slot, over %0d", want_wait, share_bound + 1);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
