// =============================================================================
// chn_lpm6_lookup_chk_pkg.sv : IPv6 lookup checker count and helpers
// =============================================================================

package chn_lpm6_lookup_chk_pkg;

  int unsigned failures = 0;

  // Token slots carry no lookup fields, so only their flags are compared
  function automatic bit slot_same(input chn_lpm6_pkg::l6_slot_t seen, input chn_lpm6_pkg::l6_slot_t sent);
    if (seen.valid !== sent.valid || seen.token !== sent.token) begin
      return 1'b0;
    end
    return !sent.valid || (seen === sent);
  endfunction

endpackage
