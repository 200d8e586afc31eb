// =============================================================================
// chn_delta_pkg.sv : delta buffer entry states and helpers
// =============================================================================

package chn_delta_pkg;

  import chn_pkg::*;

  // ===========================================================================
  // Entry states
  // ===========================================================================

  localparam int unsigned ENTRY_STATE_W = 3;

  typedef enum logic [ENTRY_STATE_W-1:0] {
    ENTRY_FREE     = 3'd0,
    ENTRY_RESERVED = 3'd1,
    ENTRY_PENDING  = 3'd2,
    ENTRY_FROZEN   = 3'd3,
    ENTRY_SHADOWED = 3'd4
  } entry_state_e;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned FIND_GROUP = 16;
  localparam int unsigned FIND_LOCAL_W = 4;
  localparam int unsigned COUNT_W = DELTA_IDX_W + 1;

  // Decision request to done pulse, in cycles
  localparam int unsigned DECIDE_LATENCY = 5;

  // Lookup slot to longest match, in cycles
  localparam int unsigned MATCH_CYCLES = 5;

  // Widest address compare made in one cycle. A wider one is split into words
  // that are joined in the next cycle.
  localparam int unsigned MATCH_WORD_W = 32;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Round robin pick over VRFs, first request after the last one served
  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
  } vrf_pick_t;

  function automatic vrf_pick_t pick_after(input logic [MAX_VRF-1:0] requests, input logic [VRF_W-1:0] last);
    vrf_pick_t pick;
    pick = '0;
    for (int vrf = MAX_VRF - 1; vrf >= 0; vrf--) begin
      if (requests[vrf]) begin
        pick.valid = 1'b1;
        pick.vrf   = VRF_W'(vrf);
      end
    end
    for (int vrf = MAX_VRF - 1; vrf >= 0; vrf--) begin
      if (requests[vrf] && (VRF_W'(vrf) > last)) begin
        pick.vrf = VRF_W'(vrf);
      end
    end
    return pick;
  endfunction

  function automatic logic [FIND_LOCAL_W-1:0] first_of_group(input logic [FIND_GROUP-1:0] bits);
    logic [FIND_LOCAL_W-1:0] index;
    index = '0;
    for (int position = FIND_GROUP - 1; position >= 0; position--) begin
      if (bits[position]) begin
        index = FIND_LOCAL_W'(position);
      end
    end
    return index;
  endfunction

endpackage
