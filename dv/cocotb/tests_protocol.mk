# =============================================================================
# tests_protocol.mk : long entry suspension tests
# =============================================================================

COCOTB_MODULES_lpm4 += test_lpm4_protocol
COCOTB_TESTS_lpm4   += test_pc_split_step test_pc_stale_group test_pc_second_long \
                       test_pc_early_step test_pc_open_round test_pc_retire_round
