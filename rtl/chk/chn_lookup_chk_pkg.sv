// =============================================================================
// chn_lookup_chk_pkg.sv : failure count shared by the lookup checkers
// =============================================================================

package chn_lookup_chk_pkg;

  int unsigned failures = 0;

endpackage
