// =============================================================================
// chn_fe_arb.sv : interleaved weighted round robin over lookup ports
// =============================================================================

module chn_fe_arb
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0]               port_eligible,
    input logic [NUM_PORTS-1:0][WEIGHT_W-1:0] port_weight,
    input logic                               decide_en,

    output logic                 grant_valid,
    output logic [NUM_PORTS-1:0] grant_onehot,
    output logic [   PORT_W-1:0] grant_port
);

  // ===========================================================================
  // Pass state
  // ===========================================================================

  // A round is a series of passes 1..max weight. A port takes part in pass k
  // if its weight is at least k and is granted once per pass, so its weight is
  // its deficit quantum counted in requests. Every request of a build costs the
  // same number of slots, which gives the same slot shares as a quantum in slots.
  logic [ WEIGHT_W-1:0] pass_q;
  logic [NUM_PORTS-1:0] served_q;
  logic [   PORT_W-1:0] last_port_q;

  logic [NUM_PORTS-1:0] weight_open;
  logic [NUM_PORTS-1:0] weight_above;
  logic [NUM_PORTS-1:0] weight_nonzero;
  logic [NUM_PORTS-1:0] candidate_now;
  logic [NUM_PORTS-1:0] candidate_next;
  logic [NUM_PORTS-1:0] candidate;
  logic                 pass_end;
  logic                 more_passes;
  logic [ WEIGHT_W-1:0] pass_next;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      weight_open[p]    = port_weight[p] >= pass_q;
      weight_above[p]   = port_weight[p] > pass_q;
      weight_nonzero[p] = port_weight[p] != '0;
    end
  end

  assign candidate_now  = port_eligible & ~served_q & weight_open;
  assign pass_end       = candidate_now == '0;
  assign more_passes    = (port_eligible & weight_above) != '0;
  assign pass_next      = more_passes ? pass_q + 1'b1 : WEIGHT_W'(1);

  // Ports in the next pass, without waiting a cycle for the pass to change
  assign candidate_next = port_eligible & (more_passes ? weight_above : weight_nonzero);
  assign candidate      = pass_end ? candidate_next : candidate_now;

  // ===========================================================================
  // Round-robin pick after the last granted port
  // ===========================================================================

  // Lowest candidate above the last grant, else the lowest of all
  always_comb begin
    logic found;
    found      = 1'b0;
    grant_port = last_port_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!found && candidate[p] && PORT_W'(p) > last_port_q) begin
        found      = 1'b1;
        grant_port = PORT_W'(p);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!found && candidate[p]) begin
        found      = 1'b1;
        grant_port = PORT_W'(p);
      end
    end
  end

  assign grant_valid = decide_en && (candidate != '0);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_onehot[p] = grant_valid && grant_port == PORT_W'(p);
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q      <= WEIGHT_W'(1);
      served_q    <= '0;
      last_port_q <= PORT_W'(NUM_PORTS - 1);
    end else if (grant_valid) begin
      last_port_q <= grant_port;
      if (pass_end) begin
        pass_q   <= pass_next;
        served_q <= grant_onehot;
      end else begin
        served_q <= served_q | grant_onehot;
      end
    end
  end

endmodule
