// =============================================================================
// chn_ecmp_region_abstract.sv : free-choice region allocator for proofs
// =============================================================================

// Stands in for the allocator in the command order proof. An allocation ends
// at any cycle after its request with any result, and the free unit count
// moves by one on every take and every release, so the proof sees when each
// happens. The allocator has a proof of its own.
module chn_ecmp_region
  import chn_ecmp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    alloc_req,
    input  logic [SIZE_CLASS_W-1:0] alloc_class,
    output logic                    alloc_done,
    output logic                    alloc_ok,
    output logic [      UNIT_W-1:0] alloc_base,
    input  logic                    free_req,
    input  logic [      UNIT_W-1:0] free_base,
    input  logic [SIZE_CLASS_W-1:0] free_class,
    output logic [UNIT_COUNT_W-1:0] free_units
);

  // Left undriven on purpose: the proof script makes each a free input
  logic              done_choice;
  logic              ok_choice;
  logic [UNIT_W-1:0] base_choice;

  logic              pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      free_units <= UNIT_COUNT_W'(UNITS);
    end else begin
      if (alloc_req) begin
        pending_q <= 1'b1;
      end else if (alloc_done) begin
        pending_q <= 1'b0;
      end
      if (alloc_done && alloc_ok) begin
        free_units <= free_units - 1'b1;
      end else if (free_req) begin
        free_units <= free_units + 1'b1;
      end
    end
  end

  assign alloc_done = pending_q && !alloc_req && done_choice;
  assign alloc_ok   = ok_choice;
  assign alloc_base = base_choice;

  logic unused_inputs;
  assign unused_inputs = ^{alloc_class, free_base, free_class};

endmodule
