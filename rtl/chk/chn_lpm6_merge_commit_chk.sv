// =============================================================================
// chn_lpm6_merge_commit_chk.sv : one IPv6 merge commit per entry or step
// =============================================================================

module chn_lpm6_merge_commit_chk (
    input logic clk,
    input logic rst_n,
    input logic run_start,
    input logic run_done,
    input logic busy,
    input logic commit_push
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Commits of the running entry, or of the running step of a long entry
  logic [1:0] commits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_q <= '0;
    end else if (run_start) begin
      commits_q <= '0;
    end else if (commit_push && commits_q != 2'd3) begin
      commits_q <= commits_q + 1'b1;
    end
  end

  a_commit_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> busy);

  a_one_commit_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> commits_q == '0);

  a_run_ends_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) run_done |-> !commit_push);

  /* verilator lint_on SYNCASYNCNET */

endmodule
