// =============================================================================
// chn_alloc_pool_chk.sv : pool list links read from written words
// =============================================================================

module chn_alloc_pool_chk (
    input logic clk,
    input logic rst_n,
    input logic prev_used,
    input logic prev_unwritten
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A buddy unlinked from the middle of its list takes its predecessor from
  // the link RAM, which must hold a word written since reset
  a_prev_written :
  assert property (prev_used |-> !prev_unwritten);

endmodule
