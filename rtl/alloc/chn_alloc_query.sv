// =============================================================================
// chn_alloc_query.sv : pool counts of one pool and VRF
// =============================================================================

module chn_alloc_query
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned POOLS      = NUM_POOLS,
    parameter int unsigned POOL_SEL_W = POOL_ID_W,
    parameter int unsigned COUNT_W    = WORDS_W
) (
    input logic clk,
    input logic rst_n,

    // Counts of every pool, zero in the rows of absent VRFs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] vrf_owned,
    input logic [MAX_VRF-1:0][  POOLS-1:0][COUNT_W-1:0] vrf_held,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  POOLS-1:0][COUNT_W-1:0]              pool_free,

    // Query, answered two cycles after the select
    input  logic [POOL_SEL_W-1:0] query_pool,
    input  logic [     VRF_W-1:0] query_vrf,
    output logic [   COUNT_W-1:0] query_free,
    output logic [   COUNT_W-1:0] query_owned,
    output logic [   COUNT_W-1:0] query_held
);

  logic [COUNT_W-1:0]              pool_free_q;
  logic [NUM_VRF-1:0][COUNT_W-1:0] pool_owned_q;
  logic [NUM_VRF-1:0][COUNT_W-1:0] pool_held_q;
  logic [  VRF_W-1:0]              vrf_q;

  // Pool select first, then VRF select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q  <= '0;
      pool_owned_q <= '0;
      pool_held_q  <= '0;
      vrf_q        <= '0;
    end else begin
      vrf_q        <= query_vrf;
      pool_free_q  <= '0;
      pool_owned_q <= '0;
      pool_held_q  <= '0;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (query_pool == POOL_SEL_W'(pool)) begin
          pool_free_q <= pool_free[pool];
          for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
            pool_owned_q[vrf] <= vrf_owned[vrf][pool];
            pool_held_q[vrf]  <= vrf_held[vrf][pool];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_free  <= '0;
      query_owned <= '0;
      query_held  <= '0;
    end else begin
      query_free  <= pool_free_q;
      query_owned <= '0;
      query_held  <= '0;
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        if (vrf_q == VRF_W'(vrf)) begin
          query_owned <= pool_owned_q[vrf];
          query_held  <= pool_held_q[vrf];
        end
      end
    end
  end

endmodule
