// =============================================================================
// chn_lpm6_merge_long.sv : presence of the routes of lengths 1 to 9
// =============================================================================

module chn_lpm6_merge_long
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16
) (
    input logic clk,
    input logic rst_n,

    // Running entry, at its start and as it retires
    input  logic            intake_long_start,
    input  logic            intake_long_retire,
    // verilator lint_off UNUSEDSIGNAL
    input  l6_delta_route_t intake_long_entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic            long_intake_present
);

  localparam int unsigned KEYS = 1022;
  localparam int unsigned KEY_W = $clog2(KEYS);
  localparam int unsigned VRF_INDEX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;

  // ===========================================================================
  // Presence bits
  // ===========================================================================

  logic [    NUM_VRF-1:0][KEYS-1:0] routes_q;
  logic                             entry_long;
  logic [VRF_INDEX_W-1:0]           entry_vrf;
  logic [            3:0]           entry_len;
  logic [      KEY_W-1:0]           entry_key;

  // The command check refuses a VRF outside NUM_VRF, so the low bits select
  assign entry_long = l6_long_entry(intake_long_entry.len);
  assign entry_vrf = intake_long_entry.vrf[VRF_INDEX_W-1:0];
  assign entry_len = intake_long_entry.len[3:0];

  // Prefixes of length l take the keys from 2^l - 2 on
  assign entry_key  = (KEY_W'(1) << entry_len) - KEY_W'(2) +
                      KEY_W'(intake_long_entry.prefix[L6_ADDR_W-1-:9] >> (4'd9 - entry_len));

  // Read as the entry starts, in each of its steps. No other long entry
  // retires before it does, so every read gives the same bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        routes_q[vrf] <= '0;
      end
      long_intake_present <= 1'b0;
    end else begin
      if (intake_long_retire && entry_long) begin
        routes_q[entry_vrf][entry_key] <= !intake_long_entry.del;
      end
      if (intake_long_start && entry_long) begin
        long_intake_present <= routes_q[entry_vrf][entry_key];
      end
    end
  end

endmodule
