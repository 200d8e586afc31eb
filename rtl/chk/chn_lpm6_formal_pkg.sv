// =============================================================================
// chn_lpm6_formal_pkg.sv : bounds and page rules of the IPv6 proofs
// =============================================================================

package chn_lpm6_formal_pkg;

  import chn_delta_pkg::DECIDE_LATENCY;
  import chn_lpm6_pkg::L6_FRAC_W;
  import chn_lpm6_pkg::L6_POOL_LF1;

  // ===========================================================================
  // Update round robin
  // ===========================================================================

  // Charge request to done pulse of the allocator, as its stage count gives
  localparam int unsigned CHARGE_LATENCY = 8;

  // One decision, pick to the next pick, in cycles that the status stream
  // does not stall: pick, load, the delta decision, the charge, one immediate
  // answer ahead of the decided status, and its transfer
  localparam int unsigned DECISION_CYCLES = 2 + DECIDE_LATENCY + 1 + CHARGE_LATENCY + 1 + 2 + 1;

  // A decision refused before the charge still takes 18 cycles, so charges
  // come at least that far apart
  localparam int unsigned CHARGE_GAP = 17;

  // A waiting VRF sees the rest of the running decision and at most one
  // decision of every other VRF
  function automatic int unsigned wait_bound(input int unsigned num_vrf);
    return num_vrf * DECISION_CYCLES;
  endfunction

  // ===========================================================================
  // Page limits
  // ===========================================================================

  // Pages of a fraction in 1/256 steps, 256 the whole pool and above
  function automatic int unsigned fraction_pages(input logic [L6_FRAC_W-1:0] fraction, input int unsigned pages);
    int unsigned capped;
    capped = (fraction > L6_FRAC_W'(256)) ? 256 : int'(fraction);
    return (capped * pages) >> 8;
  endfunction

  // Pages that no VRF can own: the merge reserve, and in LF1 the shared empty
  // segment
  function automatic int unsigned kept_pages(input int unsigned pool);
    return (pool == L6_POOL_LF1) ? 2 : 1;
  endfunction

endpackage
