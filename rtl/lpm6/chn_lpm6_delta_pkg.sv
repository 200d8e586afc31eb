// =============================================================================
// chn_lpm6_delta_pkg.sv : IPv6 delta buffer keys and helpers
// =============================================================================

package chn_lpm6_delta_pkg;

  import chn_pkg::VRF_W;
  import chn_lpm6_pkg::L6_ADDR_W;
  import chn_lpm6_pkg::L6_LEN_W;

  // Key of a route, as compared by decisions and retirement
  typedef struct packed {
    logic [VRF_W-1:0]     vrf;
    logic [L6_ADDR_W-1:0] prefix;
    logic [L6_LEN_W-1:0]  len;
  } l6_delta_key_t;

  // The lookup compare is split into words, each checked in the accept cycle
  localparam int unsigned L6_MATCH_WORD_W = 32;
  localparam int unsigned L6_MATCH_WORDS = L6_ADDR_W / L6_MATCH_WORD_W;

  // Cycles from the lookup slot to the longest match
  localparam int unsigned L6_MATCH_CYCLES = 5;

  // Prefix mask as a thermometer code, cheaper than a shift when built per entry
  function automatic logic [L6_ADDR_W-1:0] l6_len_mask(input logic [L6_LEN_W-1:0] len);
    logic [L6_ADDR_W-1:0] mask;
    for (int position = 0; position < L6_ADDR_W; position++) begin
      mask[L6_ADDR_W-1-position] = (len > L6_LEN_W'(position));
    end
    return mask;
  endfunction

endpackage
