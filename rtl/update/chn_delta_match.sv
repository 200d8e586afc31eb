// =============================================================================
// chn_delta_match.sv : lookup compare and longest-match reduction
// =============================================================================

module chn_delta_match
  import chn_pkg::DELTA_ENTRIES;
  import chn_delta_pkg::MATCH_WORD_W;
#(
    parameter type         slot_t        = chn_pkg::slot_t,
    parameter type         delta_route_t = chn_pkg::delta_route_t,
    parameter type         delta_hit_t   = chn_pkg::delta_hit_t,
    parameter type         route_t       = chn_pkg::route_t,
    parameter int unsigned ADDR_W        = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W         = chn_pkg::LEN_W
) (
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
  localparam int unsigned MATCH_WORDS = (ADDR_W + MATCH_WORD_W - 1) / MATCH_WORD_W;
  localparam int unsigned WORD_W = ADDR_W / MATCH_WORDS;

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

  // Compare words, joined in cycle 2
  logic [WIDTH_S2-1:0][MATCH_WORDS-1:0] word_match;

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      logic              candidate;
      logic [ADDR_W-1:0] mask;
      logic [ADDR_W-1:0] differ;
      candidate = slot_s1.valid && !slot_s1.token && entry_visible[entry] && (entry_route[entry].vrf == slot_s1.vrf);
      for (int position = 0; position < ADDR_W; position++) begin
        mask[ADDR_W-1-position] = (entry_route[entry].len > LEN_W'(position));
      end
      differ = (slot_s1.addr ^ entry_route[entry].prefix) & mask;
      for (int word = 0; word < MATCH_WORDS; word++) begin
        word_match[entry][word] = candidate && (differ[word*WORD_W+:WORD_W] == '0);
      end
    end
  end

  // Each candidate's result is captured here, so a write after cycle 1 cannot reach this lookup. The
  // load needs one matching word only, which keeps it off the full-width compare.
  logic   [WIDTH_S2-1:0][MATCH_WORDS-1:0] match_s2;
  logic   [WIDTH_S2-1:0][      LEN_W-1:0] len_s2;
  route_t [WIDTH_S2-1:0]                  result_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s2 <= '0;
    end else begin
      match_s2 <= word_match;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      if (word_match[entry][0]) begin
        len_s2[entry] <= entry_route[entry].len;
        if (entry_route[entry].del) begin
          result_s2[entry] <= entry_route[entry].fallback;
        end else begin
          result_s2[entry] <= '{valid: 1'b1, len: entry_route[entry].len, nh: entry_route[entry].nh};
        end
      end
    end
  end

  delta_hit_t [WIDTH_S2-1:0] hit_s2;

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      hit_s2[entry].match  = &match_s2[entry];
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
