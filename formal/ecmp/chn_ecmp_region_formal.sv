// =============================================================================
// chn_ecmp_region_formal.sv : region allocator ownership proof wrapper
// =============================================================================

module chn_ecmp_region_formal
  import chn_ecmp_pkg::*;
(
    input logic                    clk,
    input logic                    alloc_req,
    input logic [SIZE_CLASS_W-1:0] alloc_class,
    input logic                    free_req,
    input logic [      UNIT_W-1:0] free_base,
    input logic [SIZE_CLASS_W-1:0] free_class,
    input logic [      UNIT_W-1:0] watch
);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Allocator
  // ===========================================================================

  logic                    alloc_done;
  logic                    alloc_ok;
  logic [      UNIT_W-1:0] alloc_base;
  logic [UNIT_COUNT_W-1:0] free_units;

  chn_ecmp_region dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_req  (alloc_req),
      .alloc_class(alloc_class),
      .alloc_done (alloc_done),
      .alloc_ok   (alloc_ok),
      .alloc_base (alloc_base),
      .free_req   (free_req),
      .free_base  (free_base),
      .free_class (free_class),
      .free_units (free_units)
  );

  // ===========================================================================
  // One watched unit, chosen by the solver
  // ===========================================================================

  logic                    past_valid = 1'b0;
  logic [      UNIT_W-1:0] past_watch;
  logic                    pending_q;
  logic [SIZE_CLASS_W-1:0] class_q;
  logic                    owned_q;
  logic                    take;
  logic [      UNIT_W-1:0] take_span;
  logic [      UNIT_W-1:0] free_span;
  logic                    take_covers;
  logic                    free_covers;

  assign take        = alloc_done && alloc_ok;
  assign take_span   = (UNIT_W'(1) << class_q) - 1'b1;
  assign free_span   = (UNIT_W'(1) << free_class) - 1'b1;
  assign take_covers = (watch & ~take_span) == alloc_base;
  assign free_covers = (watch & ~free_span) == free_base;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_watch <= watch;
    if (!rst_n) begin
      pending_q <= 1'b0;
      class_q   <= '0;
      owned_q   <= 1'b0;
    end else begin
      if (alloc_req) begin
        pending_q <= 1'b1;
        class_q   <= alloc_class;
      end else if (alloc_done) begin
        pending_q <= 1'b0;
      end
      if (take && take_covers) begin
        owned_q <= 1'b1;
      end else if (free_req && free_covers) begin
        owned_q <= 1'b0;
      end
    end
  end

  // The engine asks for one region at a time and waits for the answer, and
  // it releases only the aligned region of a group it destroys, never while
  // an allocation runs
  always_comb begin
    if (past_valid) begin
      assume (watch == past_watch);
    end
    if (alloc_req) begin
      assume (!pending_q);
      assume (alloc_class < SIZE_CLASS_W'(SIZE_CLASSES));
    end
    if (free_req) begin
      assume (!pending_q && !alloc_req);
      assume (free_class < SIZE_CLASS_W'(SIZE_CLASSES));
      assume ((free_base & free_span) == '0);
      assume (!free_covers || owned_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // An answer only to a request, with an aligned region
      if (alloc_done) begin
        assert (pending_q);
      end
      if (take) begin
        assert ((alloc_base & take_span) == '0);

        // No unit handed out while it is owned
        if (take_covers) begin
          assert (!owned_q);
        end
      end
    end
  end

endmodule
