// =============================================================================
// chn_lpm6_rr_count.sv : waits of every VRF at the update round robin
// =============================================================================

module chn_lpm6_rr_count
  import chn_pkg::VRF_W;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned WAIT_BOUND = 40,
    parameter int unsigned WAIT_W     = $clog2(WAIT_BOUND + 2),
    parameter int unsigned PICKS_W    = $clog2(NUM_VRF + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [NUM_VRF-1:0]              queue_valid,
    input  logic                            pick,
    input  logic [  VRF_W-1:0]              pick_vrf,
    input  logic                            stalled,
    output logic [NUM_VRF-1:0][ WAIT_W-1:0] wait_cycles,
    output logic [NUM_VRF-1:0][PICKS_W-1:0] other_picks
);

  // Both counts start again when the VRF is picked or its queue empties, and
  // stop one past their bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= '0;
      other_picks <= '0;
    end else begin
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        if (!queue_valid[vrf] || (pick && pick_vrf == VRF_W'(vrf))) begin
          wait_cycles[vrf] <= '0;
          other_picks[vrf] <= '0;
        end else begin
          if (!stalled && wait_cycles[vrf] != WAIT_W'(WAIT_BOUND + 1)) begin
            wait_cycles[vrf] <= wait_cycles[vrf] + 1'b1;
          end
          if (pick && other_picks[vrf] != PICKS_W'(NUM_VRF)) begin
            other_picks[vrf] <= other_picks[vrf] + 1'b1;
          end
        end
      end
    end
  end

endmodule
