# =============================================================================
# tests_ecmp_cover.mk : directed cases for ECMP resolver cover points
# =============================================================================

COCOTB_MODULES_ecmp += test_ecmp_cover
COCOTB_TESTS_ecmp   += test_cover_table_full
