# =============================================================================
# tests_steps.mk : long entries in group steps, tests of both builds
# =============================================================================

COCOTB_MODULES_lpm4 += test_lpm4_steps
COCOTB_TESTS_lpm4   += test_long_over_chunks test_long_with_vrf_burst test_sustained_churn test_share_in_long_merge

# rpf2 keeps one run through the group steps, the lookup share in a long
# merge, whose floor allows for a source and destination pair straddling a
# window edge. Its other long runs repeat those of lpm4 on the same core with
# only the ports changed, so they run with the runs of record under make
# capacity.
COCOTB_MODULES_rpf2 += test_rpf2_steps
COCOTB_TESTS_rpf2   += test_share_in_long_merge
COCOTB_RECORD_rpf2  += test_long_over_chunks test_long_with_vrf_burst
