// =============================================================================
// chn_lpm6_merge_entry.sv : stage, range and rule of a delta entry
// =============================================================================

module chn_lpm6_merge_entry
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  l6_delta_route_t                  entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [L6_STAGE_W-1:0] entry_stage,
    output l6_route_t                        entry_cover_route,
    output logic            [    HEAD_W-1:0] entry_range_low,
    output logic            [    HEAD_W-1:0] entry_range_high,
    output m6_build_cfg_t                    entry_cfg_route,
    output m6_build_cfg_t                    entry_cfg_new
);

  logic      [L6_LEN_W-1:0] free_bits;
  logic      [  HEAD_W-1:0] free_mask;
  logic      [  HEAD_W-1:0] position;
  logic                     fallback_here;
  logic                     entry_long;
  l6_route_t                added;

  assign entry_stage = l6_stage_of_len(entry.len);
  assign entry_long = l6_long_entry(entry.len);

  // Positions of the route in its node
  assign free_bits = m6_level_top(entry_stage) - entry.len;
  assign free_mask = entry_long ? HEAD_W'(GROUP_POSITIONS - 1) : HEAD_W'((9'd1 << free_bits) - 9'd1);
  assign position = m6_position(entry.prefix, entry_stage);
  assign entry_range_low = entry_long ? '0 : (position & ~free_mask);
  assign entry_range_high = entry_long ? free_mask : (position | free_mask);

  // A fallback replaces the route only where it lives in the same stage
  assign fallback_here = entry.fallback.valid && (entry.fallback.len != '0) && (l6_stage_of_len(
      entry.fallback.len
  ) == entry_stage);

  always_comb begin
    added.valid = 1'b1;
    added.len   = entry.len;
    added.nh    = entry.nh;
  end

  assign entry_cover_route = entry.del ? (fallback_here ? entry.fallback : '0) : added;

  // Build settings of the route's node, and of a new node
  always_comb begin
    entry_cfg_route            = m6_cfg_node(entry_stage);
    entry_cfg_route.op         = entry.del ? BUILD_DELETE : BUILD_ADD;
    entry_cfg_route.range_low  = entry_range_low;
    entry_cfg_route.range_high = entry_range_high;
    entry_cfg_route.route_len  = entry.len;
    entry_cfg_route.new_leaf   = m6_codec::to_leaf(entry_cover_route);
    entry_cfg_new              = entry_cfg_route;
    entry_cfg_new.empty_node   = 1'b1;
  end

endmodule
