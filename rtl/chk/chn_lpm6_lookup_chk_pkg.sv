// =============================================================================
// chn_lpm6_lookup_chk_pkg.sv : IPv6 front end and top checker count
// =============================================================================

package chn_lpm6_lookup_chk_pkg;

  int unsigned failures = 0;

endpackage
