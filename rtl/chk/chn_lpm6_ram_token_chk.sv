// =============================================================================
// chn_lpm6_ram_token_chk.sv : stage RAM written by a merge only on tokens
// =============================================================================

module chn_lpm6_ram_token_chk #(
    parameter int unsigned OFFSET = 0
) (
    input logic clk,
    input logic rst_n,
    input logic token_in,
    input logic init,
    input logic ram_write,
    input logic pop,
    input logic req_valid
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Token of the slot that reaches the RAM in this cycle
  logic [OFFSET:0] token_q;

  assign token_q[0] = token_in;

  for (genvar cycle = 1; cycle <= OFFSET; cycle++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        token_q[cycle] <= 1'b0;
      end else begin
        token_q[cycle] <= token_q[cycle-1];
      end
    end
  end

  a_write_on_token :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && !init |-> token_q[OFFSET] && pop);

  a_pop_on_token :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (token_q[OFFSET] && req_valid && !init));

  /* verilator lint_on SYNCASYNCNET */

endmodule
