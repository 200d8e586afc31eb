// =============================================================================
// chn_merge_entry.sv : entry range, rule leaf and build settings
// =============================================================================

module chn_merge_entry
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input  logic         [      LEN_W-1:0] delta_merge_len,
    input  delta_route_t                   entry,
    input  logic         [            1:0] target_level,
    input  logic         [ G1_INDEX_W-1:0] group_index,
    input  leaf_t                          up_leaf,
    output logic         [            1:0] entry_level,
    output logic         [POOL_ADDR_W-1:0] group_addr,
    output route_t                         target_fallback,
    output build_cfg_t                     cfg_rule,
    output build_cfg_t                     cfg_walk1,
    output build_cfg_t                     cfg_walk2,
    output build_cfg_t                     cfg_set1,
    output build_cfg_t                     cfg_set2,
    output logic         [     HEAD_W-1:0] position_l1,
    output logic         [     HEAD_W-1:0] position_l2
);

  localparam logic [LEN_W-1:0] TOP_L1 = LEN_W'(16);
  localparam logic [LEN_W-1:0] TOP_L2 = LEN_W'(24);
  localparam logic [LEN_W-1:0] TOP_L3 = LEN_W'(32);
  localparam logic [HEAD_W-1:0] LAST_GROUP = HEAD_W'(GROUP_POSITIONS - 1);
  localparam logic [HEAD_W-1:0] LAST_CHUNK = HEAD_W'(CHUNK_POSITIONS - 1);

  logic  [HEAD_W-1:0] target_low;
  logic  [HEAD_W-1:0] target_high;
  logic  [ LEN_W-1:0] target_top;
  logic  [ LEN_W-1:0] target_bottom;
  leaf_t              target_leaf;
  logic  [      15:0] span_mask;

  // ===========================================================================
  // Range at the target level
  // ===========================================================================

  assign entry_level = (delta_merge_len == '0) ? LEVEL_DEF :
                       (delta_merge_len <= LEN_W'(16)) ? LEVEL_1 :
                       (delta_merge_len <= LEN_W'(24)) ? LEVEL_2 : LEVEL_3;

  assign position_l1 = HEAD_W'(entry.prefix[21:16]);
  assign position_l2 = entry.prefix[15:8];
  assign target_top = (target_level == LEVEL_1) ? TOP_L1 : (target_level == LEVEL_2) ? TOP_L2 : TOP_L3;
  assign target_bottom = target_top - LEN_W'(15) + ((target_level == LEVEL_1) ? '0 : LEN_W'(8));
  assign span_mask = (16'd1 << (target_top - entry.len)) - 16'd1;
  assign group_addr = POOL_ADDR_W'({entry.vrf, group_index});

  // Routes shorter than /10 cover whole groups
  always_comb begin
    case (target_level)
      LEVEL_1: target_low = position_l1;
      LEVEL_2: target_low = position_l2;
      default: target_low = entry.prefix[7:0];
    endcase
    target_high = target_low | HEAD_W'(span_mask);
    if ((target_level == LEVEL_1) && (span_mask[15:6] != '0)) begin
      target_low  = '0;
      target_high = LAST_GROUP;
    end
  end

  // Fallback counts only when it lives at the target level
  always_comb begin
    target_fallback = entry.fallback;
    if (!entry.fallback.valid || (entry.fallback.len < target_bottom)) begin
      target_fallback = '0;
    end
    target_leaf = entry.del ? route_leaf(target_fallback) : route_leaf('{valid: 1'b1, len: entry.len, nh: entry.nh});
  end

  // ===========================================================================
  // Build settings
  // ===========================================================================

  always_comb begin
    cfg_rule                = '0;
    cfg_rule.op             = entry.del ? BUILD_DELETE : BUILD_ADD;
    cfg_rule.last_position  = (target_level == LEVEL_1) ? LAST_GROUP : LAST_CHUNK;
    cfg_rule.range_low      = target_low;
    cfg_rule.range_high     = target_high;
    cfg_rule.level_top      = target_top;
    cfg_rule.route_len      = entry.len;
    cfg_rule.new_leaf       = target_leaf;

    cfg_walk1               = '0;
    cfg_walk1.op            = BUILD_WALK;
    cfg_walk1.last_position = LAST_GROUP;
    cfg_walk1.level_top     = TOP_L1;

    cfg_walk2               = cfg_walk1;
    cfg_walk2.last_position = LAST_CHUNK;
    cfg_walk2.level_top     = TOP_L2;

    cfg_set1                = cfg_walk1;
    cfg_set1.op             = BUILD_SET;
    cfg_set1.range_low      = position_l1;
    cfg_set1.range_high     = position_l1;
    cfg_set1.new_leaf       = up_leaf;

    cfg_set2                = cfg_walk2;
    cfg_set2.op             = BUILD_SET;
    cfg_set2.range_low      = position_l2;
    cfg_set2.range_high     = position_l2;
    cfg_set2.new_leaf       = up_leaf;
  end

endmodule
