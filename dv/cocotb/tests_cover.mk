# =============================================================================
# tests_cover.mk : directed cases for cover points of the LPM builds
# =============================================================================

COCOTB_MODULES_lpm4 += test_lpm4_cover
COCOTB_TESTS_lpm4   += test_cover_command_stall test_cover_apb_reset test_cover_delta_full
