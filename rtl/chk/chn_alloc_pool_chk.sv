// =============================================================================
// chn_alloc_pool_chk.sv : pool links, reserve and page return checks
// =============================================================================

module chn_alloc_pool_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state_q,
    input logic       free_start,
    input logic       free_in_lent,
    input logic       swap_reserve,
    input logic       prev_used,
    input logic       prev_unwritten
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Copies of the unit's state encoding, whose enum is local to the unit
  localparam logic [3:0] ST_IDLE = 4'd1;
  localparam logic [3:0] ST_SPLIT = 4'd4;
  localparam logic [3:0] ST_FREE_PAGE = 4'd9;

  // ===========================================================================
  // Link RAM
  // ===========================================================================

  // A buddy unlinked from the middle of its list takes its predecessor from
  // the link RAM, which must hold a word written since reset
  a_prev_written :
  assert property (@(posedge clk) disable iff (!rst_n) prev_used |-> !prev_unwritten);

  // ===========================================================================
  // Reserve and page return
  // ===========================================================================

  c_block_split :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_SPLIT);

  c_page_to_shared :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_FREE_PAGE && !swap_reserve);

  c_reserve_swap :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_FREE_PAGE && swap_reserve);

  c_reserve_back_free :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_IDLE && free_start && free_in_lent);

  /* verilator lint_on SYNCASYNCNET */

endmodule
