// =============================================================================
// chn_lpm6_delta_match.sv : 128-bit lookup compare and longest match
// =============================================================================

module chn_lpm6_delta_match
  import chn_pkg::DELTA_ENTRIES;
  import chn_lpm6_pkg::*;
  import chn_lpm6_delta_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Port and tag fields of the slot are not needed for the match
    /* verilator lint_off UNUSEDSIGNAL */
    input  l6_slot_t                            slot_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [DELTA_ENTRIES-1:0] entry_visible,
    input  l6_delta_route_t [DELTA_ENTRIES-1:0] entry_route,
    output l6_delta_hit_t                       delta_hit_s6
);

  localparam int unsigned REDUCE = 4;
  localparam int unsigned WIDTH_S2 = DELTA_ENTRIES;
  localparam int unsigned WIDTH_S3 = WIDTH_S2 / REDUCE;
  localparam int unsigned WIDTH_S4 = WIDTH_S3 / REDUCE;
  localparam int unsigned WIDTH_S5 = WIDTH_S4 / REDUCE;

  // ===========================================================================
  // Reduction helpers
  // ===========================================================================

  function automatic l6_delta_hit_t longer(input l6_delta_hit_t first, input l6_delta_hit_t second);
    if (second.match && (!first.match || second.len > first.len)) begin
      return second;
    end
    return first;
  endfunction

  function automatic l6_delta_hit_t longest4(input l6_delta_hit_t [REDUCE-1:0] hits);
    return longer(longer(hits[0], hits[1]), longer(hits[2], hits[3]));
  endfunction

  // ===========================================================================
  // Cycle 1: word compares against every entry
  // ===========================================================================

  // Everything a lookup needs from an entry is captured here, so a write after
  // cycle 1 cannot reach it
  logic [WIDTH_S2-1:0]                     candidate;
  logic [WIDTH_S2-1:0][L6_MATCH_WORDS-1:0] word_equal;

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      logic [L6_ADDR_W-1:0] differ;
      candidate[entry] = slot_s1.valid && !slot_s1.token && entry_visible[entry] &&
          (entry_route[entry].vrf == slot_s1.vrf);
      differ = (slot_s1.addr ^ entry_route[entry].prefix) & l6_len_mask(entry_route[entry].len);
      for (int word = 0; word < L6_MATCH_WORDS; word++) begin
        word_equal[entry][word] = (differ[word*L6_MATCH_WORD_W+:L6_MATCH_WORD_W] == '0);
      end
    end
  end

  logic      [WIDTH_S2-1:0]                     candidate_s2;
  logic      [WIDTH_S2-1:0][L6_MATCH_WORDS-1:0] word_equal_s2;
  logic      [WIDTH_S2-1:0][      L6_LEN_W-1:0] len_s2;
  l6_route_t [WIDTH_S2-1:0]                     result_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s2 <= '0;
    end else begin
      candidate_s2 <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      if (candidate[entry]) begin
        word_equal_s2[entry] <= word_equal[entry];
        len_s2[entry]        <= entry_route[entry].len;
        if (entry_route[entry].del) begin
          result_s2[entry] <= entry_route[entry].fallback;
        end else begin
          result_s2[entry] <= '{valid: 1'b1, len: entry_route[entry].len, nh: entry_route[entry].nh};
        end
      end
    end
  end

  // ===========================================================================
  // Cycle 2: entry match and the first 4:1 reduction
  // ===========================================================================

  l6_delta_hit_t [WIDTH_S2-1:0] hit_s2;

  always_comb begin
    for (int entry = 0; entry < WIDTH_S2; entry++) begin
      hit_s2[entry].match  = candidate_s2[entry] && (&word_equal_s2[entry]);
      hit_s2[entry].len    = len_s2[entry];
      hit_s2[entry].result = result_s2[entry];
    end
  end

  // ===========================================================================
  // Cycles 3 to 5: reduce 4:1 per cycle
  // ===========================================================================

  l6_delta_hit_t [WIDTH_S3-1:0] hit_s3;
  l6_delta_hit_t [WIDTH_S4-1:0] hit_s4;
  l6_delta_hit_t [WIDTH_S5-1:0] hit_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s3       <= '0;
      hit_s4       <= '0;
      hit_s5       <= '0;
      delta_hit_s6 <= '0;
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
      delta_hit_s6 <= longest4(hit_s5);
    end
  end

endmodule
