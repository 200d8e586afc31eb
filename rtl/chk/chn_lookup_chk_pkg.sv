// =============================================================================
// chn_lookup_chk_pkg.sv : shared lookup checker count and helpers
// =============================================================================

package chn_lookup_chk_pkg;

  int unsigned failures = 0;

  // Token slots carry no lookup fields, so only their flags are compared
  function automatic bit slot_same(input chn_pkg::slot_t seen, input chn_pkg::slot_t sent);
    if (seen.valid !== sent.valid || seen.token !== sent.token) begin
      return 1'b0;
    end
    return !sent.valid || (seen === sent);
  endfunction

endpackage
