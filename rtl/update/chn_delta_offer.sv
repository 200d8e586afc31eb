// =============================================================================
// chn_delta_offer.sv : hand-off of pending entries to the merge engine
// =============================================================================

module chn_delta_offer
  import chn_pkg::DELTA_ENTRIES;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::VRF_W;
  import chn_pkg::G1_INDEX_W;
  import chn_delta_pkg::*;
#(
    parameter int unsigned NUM_VRF       = 16,
    parameter type         delta_route_t = chn_pkg::delta_route_t,
    parameter int unsigned LEN_W         = chn_pkg::LEN_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [DELTA_ENTRIES-1:0] entry_eligible,
    input  logic         [DELTA_ENTRIES-1:0] entry_disturb,
    input  logic                             hold_load,
    input  delta_route_t [DELTA_ENTRIES-1:0] entry_route,
    output logic                             delta_merge_valid,
    output logic         [  DELTA_IDX_W-1:0] delta_merge_idx,
    output delta_route_t                     delta_merge_route,
    input  logic                             merge_delta_take,
    input  logic                             merge_delta_round_start,
    input  logic                             merge_delta_long_held,
    output logic                             delta_merge_round_done
);

  // ===========================================================================
  // Rounds between the steps of a long entry
  // ===========================================================================

  logic [DELTA_ENTRIES-1:0] entry_short;
  logic [DELTA_ENTRIES-1:0] entry_allowed;
  logic [DELTA_ENTRIES-1:0] round_snapshot_q;
  logic                     round_open_q;
  logic                     round_valid_q;
  logic                     round_left_q;

  // Level-1 entries of length 1 to 9 span several groups and are merged in steps
  always_comb begin
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      entry_short[entry] = (entry_route[entry].len == '0) || (entry_route[entry].len >= LEN_W'(G1_INDEX_W));
    end
  end

  always_comb begin
    // An entry taken in the round leaves the snapshot, and its slot may come back
    // holding a long entry before the round ends
    if (round_open_q) begin
      entry_allowed = entry_eligible & round_snapshot_q & entry_short;
    end else if (merge_delta_long_held) begin
      entry_allowed = entry_eligible & entry_short;
    end else begin
      entry_allowed = entry_eligible;
    end
  end

  // The round is judged one cycle after the snapshot, on a registered reduction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_open_q  <= 1'b0;
      round_valid_q <= 1'b0;
      round_left_q  <= 1'b0;
    end else begin
      // The round after the last step of a long entry runs on without it
      if (merge_delta_round_start) begin
        round_open_q <= 1'b1;
      end else if (!merge_delta_long_held && delta_merge_round_done) begin
        round_open_q <= 1'b0;
      end
      round_valid_q <= round_open_q && !merge_delta_round_start;
      round_left_q  <= |(round_snapshot_q & entry_eligible);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_snapshot_q <= '0;
    end else if (merge_delta_round_start) begin
      round_snapshot_q <= entry_eligible & entry_short;
    end else if (merge_delta_take) begin
      round_snapshot_q[delta_merge_idx] <= 1'b0;
    end
  end

  assign delta_merge_round_done = round_open_q && round_valid_q && !round_left_q;

  // ===========================================================================
  // VRF round robin
  // ===========================================================================

  logic [DELTA_ENTRIES-1:0]                    eligible_s1;
  logic [      MAX_VRF-1:0][DELTA_ENTRIES-1:0] entry_in_vrf;
  logic [      MAX_VRF-1:0]                    vrf_ready_s1;
  logic [        VRF_W-1:0]                    last_vrf_q;
  logic [        VRF_W-1:0]                    pick_vrf;
  logic                                        pick_valid;
  logic [        VRF_W-1:0]                    pick_vrf_s2;
  logic                                        pick_valid_s2;

  // Rows of absent VRFs stay empty
  always_comb begin
    entry_in_vrf = '0;
    vrf_ready_s1 = '0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
        entry_in_vrf[vrf][entry] = (entry_route[entry].vrf == VRF_W'(vrf));
      end
      vrf_ready_s1[vrf] = |(eligible_s1 & entry_in_vrf[vrf]);
    end
  end

  // First ready VRF after the last one served
  always_comb begin
    vrf_pick_t choice;
    choice     = pick_after(vrf_ready_s1, last_vrf_q);
    pick_vrf   = choice.vrf;
    pick_valid = choice.valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_s1   <= '0;
      pick_valid_s2 <= 1'b0;
      pick_vrf_s2   <= '0;
    end else begin
      eligible_s1   <= entry_allowed;
      pick_valid_s2 <= pick_valid;
      pick_vrf_s2   <= pick_vrf;
    end
  end

  // ===========================================================================
  // Entry search inside the picked VRF
  // ===========================================================================

  // Entries after the last one offered in the VRF come first, so churn on low indices cannot starve the others
  logic [DELTA_ENTRIES-1:0]                  search_bits;
  logic [DELTA_ENTRIES-1:0]                  after_last;
  logic [      MAX_VRF-1:0][DELTA_IDX_W-1:0] last_idx_q;
  logic                                      after_any_s4;
  logic [  DELTA_IDX_W-1:0]                  after_idx_s4;
  logic                                      found_any_s4;
  logic [  DELTA_IDX_W-1:0]                  found_idx_s4;
  logic                                      wrap_any_s4;
  logic [  DELTA_IDX_W-1:0]                  wrap_idx_s4;
  logic                                      pick_valid_s3;
  logic                                      pick_valid_s4;

  always_comb begin
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      after_last[entry] = DELTA_IDX_W'(entry) > last_idx_q[pick_vrf_s2];
    end
    search_bits = eligible_s1 & entry_in_vrf[pick_vrf_s2];
  end

  chn_delta_find #(
      .WIDTH(DELTA_ENTRIES)
  ) u_find_after (
      .clk         (clk),
      .find_bits   (search_bits & after_last),
      .found_any_s2(after_any_s4),
      .found_idx_s2(after_idx_s4)
  );

  chn_delta_find #(
      .WIDTH(DELTA_ENTRIES)
  ) u_find_wrap (
      .clk         (clk),
      .find_bits   (search_bits),
      .found_any_s2(wrap_any_s4),
      .found_idx_s2(wrap_idx_s4)
  );

  assign found_any_s4 = wrap_any_s4;
  assign found_idx_s4 = after_any_s4 ? after_idx_s4 : wrap_idx_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s3 <= 1'b0;
      pick_valid_s4 <= 1'b0;
    end else begin
      pick_valid_s3 <= pick_valid_s2;
      pick_valid_s4 <= pick_valid_s3;
    end
  end

  // ===========================================================================
  // Offer register
  // ===========================================================================

  logic load;
  logic drop;

  // The candidate is some cycles old, so it is checked again against the current state. No offer
  // starts in a lock or write cycle, which keeps the write decode off the load path. A round start
  // drops the offer, because the snapshot taken then decides what may be offered.
  assign load = !delta_merge_valid && !hold_load && !merge_delta_round_start && pick_valid_s4 && found_any_s4 &&
      entry_allowed[found_idx_s4];
  assign drop = delta_merge_valid && (merge_delta_take || merge_delta_round_start || entry_disturb[delta_merge_idx] ||
      !entry_allowed[delta_merge_idx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_merge_valid <= 1'b0;
      delta_merge_idx   <= '0;
      last_vrf_q        <= '0;
      last_idx_q        <= '0;
    end else begin
      if (load) begin
        delta_merge_valid                         <= 1'b1;
        delta_merge_idx                           <= found_idx_s4;
        last_vrf_q                                <= entry_route[found_idx_s4].vrf;
        last_idx_q[entry_route[found_idx_s4].vrf] <= found_idx_s4;
      end else if (drop) begin
        delta_merge_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      delta_merge_route <= entry_route[found_idx_s4];
    end
  end

endmodule
