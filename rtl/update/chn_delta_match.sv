// =============================================================================
// chn_delta_match.sv : lookup compare and longest-match reduction
// =============================================================================

module chn_delta_match
  import chn_pkg::*;
  import chn_delta_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Port, tag and source fields of the slot are not needed for the match
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                            slot_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [DELTA_ENTRIES-1:0] entry_visible,
    input  delta_route_t [DELTA_ENTRIES-1:0] entry_route,
    output delta_hit_t                       delta_hit
);

  localparam int unsigned REDUCE = 4;
  localparam int unsigned WIDTH_S2 = DELTA_ENTRIES;
  localparam int unsigned WIDTH_S3 = WIDTH_S2 / REDUCE;
  localparam int unsigned WIDTH_S4 = WIDTH_S3 / REDUCE;
  localparam int unsigned WIDTH_S5 = WIDTH_S4 / REDUCE;

  // ===========================================================================
  // Reduction helpers
  // ===========================================================================

  function automatic delta_hit_t longer(input delta_hit_t first, input delta_hit_t second);
    if (second.match && (!first.match || second.len > first.len)) begin
      return second;
    end
    return first;
  endfunction

  function automatic delta_hit_t longest4(input delta_hit_t [REDUCE-1:0] hits);
    return longer(longer(hits[0], hits[1]), longer(hits[2], hits[3]));
  endfunction

  // ===========================================================================
  // Cycle 1: compare against every entry
  // ===========================================================================

  logic       [WIDTH_S2-1:0] entry_match;
  delta_hit_t [WIDTH_S2-1:0] hit_s2;

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      entry_match[entry] = slot_s1.valid && !slot_s1.token && entry_visible[entry] &&
          (entry_route[entry].vrf == slot_s1.vrf) &&
          (((slot_s1.addr ^ entry_route[entry].prefix) & len_mask(entry_route[entry].len)) == '0);
    end
  end

  // Each matching entry's result is captured here, so a write after cycle 1 cannot reach this lookup
  logic   [WIDTH_S2-1:0]            match_s2;
  logic   [WIDTH_S2-1:0][LEN_W-1:0] len_s2;
  route_t [WIDTH_S2-1:0]            result_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s2 <= '0;
    end else begin
      match_s2 <= entry_match;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      if (entry_match[entry]) begin
        len_s2[entry] <= entry_route[entry].len;
        if (entry_route[entry].del) begin
          result_s2[entry] <= entry_route[entry].fallback;
        end else begin
          result_s2[entry] <= '{valid: 1'b1, len: entry_route[entry].len, nh: entry_route[entry].nh};
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      hit_s2[entry].match  = match_s2[entry];
      hit_s2[entry].len    = len_s2[entry];
      hit_s2[entry].result = result_s2[entry];
    end
  end

  // ===========================================================================
  // Cycles 2 to 5: reduce 4:1 per cycle
  // ===========================================================================

  delta_hit_t [WIDTH_S3-1:0] hit_s3;
  delta_hit_t [WIDTH_S4-1:0] hit_s4;
  delta_hit_t [WIDTH_S5-1:0] hit_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s3    <= '0;
      hit_s4    <= '0;
      hit_s5    <= '0;
      delta_hit <= '0;
    end else begin
      for (int group = 0; group < WIDTH_S3; group++) begin
        hit_s3[group] <= longest4(hit_s2[group*REDUCE+:REDUCE]);
      end
      for (int group = 0; group < WIDTH_S4; group++) begin
        hit_s4[group] <= longest4(hit_s3[group*REDUCE+:REDUCE]);
      end
      for (int group = 0; group < WIDTH_S5; group++) begin
        hit_s5[group] <= longest4(hit_s4[group*REDUCE+:REDUCE]);
      end
      delta_hit <= longest4(hit_s5);
    end
  end

endmodule
