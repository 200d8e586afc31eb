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
    output build_op_e                        entry_rule,
    output l6_leaf_t                         entry_leaf,
    output l6_route_t                        entry_cover_route,
    output logic            [    HEAD_W-1:0] entry_range_low,
    output logic            [    HEAD_W-1:0] entry_range_high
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

  assign entry_rule = entry.del ? BUILD_DELETE : BUILD_ADD;
  assign entry_cover_route = entry.del ? (fallback_here ? entry.fallback : '0) : added;
  assign entry_leaf = m6_route_leaf(entry_cover_route);

endmodule
