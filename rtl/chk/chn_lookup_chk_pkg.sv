// =============================================================================
// chn_lookup_chk_pkg.sv : shared lookup checker count and helpers
// =============================================================================

package chn_lookup_chk_pkg;

  int unsigned failures = 0;

  // Token slots carry no lookup fields, so only their flags are compared. The
  // class serves both engines' slot types and stays in this package.
  /* verilator lint_off DECLFILENAME */
  class slot_compare #(
      type slot_t = chn_pkg::slot_t
  );
    static function bit same(input slot_t seen, input slot_t sent);
      if (seen.valid !== sent.valid || seen.token !== sent.token) begin
        return 1'b0;
      end
      return !sent.valid || (seen === sent);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
