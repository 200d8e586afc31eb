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

  // Key of a route, as compared by decisions and retirement
  typedef struct packed {
    logic [VRF_W-1:0]  vrf;
    logic [ADDR_W-1:0] prefix;
    logic [LEN_W-1:0]  len;
  } delta_key_t;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned FIND_GROUP = 16;
  localparam int unsigned FIND_LOCAL_W = 4;
  localparam int unsigned COUNT_W = DELTA_IDX_W + 1;

  // Decision request to done pulse, in cycles
  localparam int unsigned DECIDE_LATENCY = 5;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Prefix mask as a thermometer code, cheaper than a shift when built per entry
  function automatic logic [ADDR_W-1:0] len_mask(input logic [LEN_W-1:0] len);
    logic [ADDR_W-1:0] mask;
    for (int position = 0; position < ADDR_W; position++) begin
      mask[ADDR_W-1-position] = (len > LEN_W'(position));
    end
    return mask;
  endfunction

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
