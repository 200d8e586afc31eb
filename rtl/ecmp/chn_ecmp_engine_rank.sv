// =============================================================================
// chn_ecmp_engine_rank.sv : count ranking for the extra bucket
// =============================================================================

module chn_ecmp_engine_rank
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                           rank_start,
    input  logic [   MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] rank_counts,
    input  logic [   MAX_MEMBERS-1:0]                      rank_stay,
    input  logic [MEMBER_COUNT_W-1:0]                      rank_extra,
    output logic                                           rank_done,
    output logic [   MAX_MEMBERS-1:0]                      rank_plus
);

  // An entry ranks below every staying entry with a larger count, and below
  // those of equal count and lower index. The rank_extra entries of lowest
  // rank get one bucket more than the share.

  // ===========================================================================
  // Walk over the entries
  // ===========================================================================

  logic                      walk_active_q;
  logic [MEMBER_INDEX_W-1:0] walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_index_q  <= '0;
    end else begin
      if (rank_start) begin
        walk_active_q <= 1'b1;
        walk_index_q  <= '0;
      end else if (walk_active_q) begin
        walk_index_q <= walk_index_q + 1'b1;
        if (walk_index_q == MEMBER_INDEX_W'(MAX_MEMBERS - 1)) begin
          walk_active_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Select, compare, count
  // ===========================================================================

  logic                       select_valid_q;
  logic                       select_last_q;
  logic [ MEMBER_INDEX_W-1:0] select_index_q;
  logic [GROUP_BUCKETS_W-1:0] select_count_q;

  logic                       compare_valid_q;
  logic                       compare_last_q;
  logic [ MEMBER_INDEX_W-1:0] compare_index_q;
  logic [    MAX_MEMBERS-1:0] ahead_q;
  logic [    MAX_MEMBERS-1:0] ahead;

  logic                       count_valid_q;
  logic                       count_last_q;
  logic [ MEMBER_INDEX_W-1:0] count_index_q;
  logic [ MEMBER_COUNT_W-1:0] rank_q;
  logic [ MEMBER_COUNT_W-1:0] rank;

  always_comb begin
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      ahead[entry] = rank_stay[entry] && ((rank_counts[entry] > select_count_q) ||
          ((rank_counts[entry] == select_count_q) && (MEMBER_INDEX_W'(entry) < select_index_q)));
    end
  end

  always_comb begin
    rank = '0;
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      rank = rank + MEMBER_COUNT_W'(ahead_q[entry]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q  <= 1'b0;
      compare_valid_q <= 1'b0;
      count_valid_q   <= 1'b0;
    end else begin
      select_valid_q  <= walk_active_q;
      compare_valid_q <= select_valid_q;
      count_valid_q   <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_active_q) begin
      select_index_q <= walk_index_q;
      select_count_q <= rank_counts[walk_index_q];
      select_last_q  <= walk_index_q == MEMBER_INDEX_W'(MAX_MEMBERS - 1);
    end
    if (select_valid_q) begin
      compare_index_q <= select_index_q;
      compare_last_q  <= select_last_q;
      ahead_q         <= ahead;
    end
    if (compare_valid_q) begin
      count_index_q <= compare_index_q;
      count_last_q  <= compare_last_q;
      rank_q        <= rank;
    end
  end

  // ===========================================================================
  // Extra bucket flags
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_plus <= '0;
      rank_done <= 1'b0;
    end else begin
      rank_done <= count_valid_q && count_last_q;
      if (rank_start) begin
        rank_plus <= '0;
      end else if (count_valid_q) begin
        rank_plus[count_index_q] <= rank_stay[count_index_q] && (rank_q < rank_extra);
      end
    end
  end

endmodule
