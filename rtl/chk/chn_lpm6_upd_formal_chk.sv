// =============================================================================
// chn_lpm6_upd_formal_chk.sv : IPv6 update round robin bound assertions
// =============================================================================

module chn_lpm6_upd_formal_chk
  import chn_pkg::VRF_W;
  import chn_delta_pkg::DECIDE_LATENCY;
  import chn_lpm6_formal_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_VRF-1:0] queue_valid,
    input logic               pick,
    input logic [  VRF_W-1:0] pick_vrf,
    input logic               sts_tvalid,
    input logic               sts_tready,
    input logic               upd_delta_dec_valid,
    input logic               delta_upd_dec_done,
    input logic               upd_alloc_charge_valid,
    input logic               alloc_upd_charge_done
);

  // ===========================================================================
  // Bound
  // ===========================================================================

  localparam int unsigned WAIT_BOUND = wait_bound(NUM_VRF);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int unsigned PICKS_W = $clog2(NUM_VRF + 1);

  // ===========================================================================
  // Waits of every VRF
  // ===========================================================================

  // Cycles in which a status waits for the client stall every VRF alike, so
  // they are not counted
  logic [NUM_VRF-1:0][ WAIT_W-1:0] wait_cycles;
  logic [NUM_VRF-1:0][PICKS_W-1:0] other_picks;

  chn_lpm6_rr_count #(
      .NUM_VRF   (NUM_VRF),
      .WAIT_BOUND(WAIT_BOUND)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(queue_valid),
      .pick       (pick),
      .pick_vrf   (pick_vrf),
      .stalled    (sts_tvalid && !sts_tready),
      .wait_cycles(wait_cycles),
      .other_picks(other_picks)
  );

  // ===========================================================================
  // Round robin
  // ===========================================================================

  for (genvar vrf = 0; vrf < NUM_VRF; vrf++) begin : g_vrf
    a_rr_turn :
    assert property (@(posedge clk) disable iff (!rst_n) other_picks[vrf] <= PICKS_W'(NUM_VRF - 1));

    a_rr_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[vrf] <= WAIT_W'(WAIT_BOUND));
  end

  // ===========================================================================
  // Latencies that the bound takes
  // ===========================================================================

  a_decide_latency :
  assert property (@(posedge clk) disable iff (!rst_n) upd_delta_dec_valid |-> ##DECIDE_LATENCY delta_upd_dec_done);

  a_decide_done :
  assert property (@(posedge clk) disable iff (!rst_n) delta_upd_dec_done |-> $past(
      upd_delta_dec_valid, DECIDE_LATENCY
  ));

  a_charge_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   upd_alloc_charge_valid |-> ##CHARGE_LATENCY alloc_upd_charge_done);

  a_charge_done :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_upd_charge_done |-> $past(
      upd_alloc_charge_valid, CHARGE_LATENCY
  ));

endmodule
