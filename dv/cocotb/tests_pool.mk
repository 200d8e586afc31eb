# =============================================================================
# tests_pool.mk : page hold and merge reserve tests
# =============================================================================

COCOTB_MODULES_lpm4 += test_lpm4_pool
COCOTB_TESTS_lpm4   += test_pool_quota_exact test_pool_reserve_lf1 test_pool_reserve_lf3 test_pool_reserve_c2 \
                       test_pool_reserve_lf2 test_pool_long_delete \
                       test_pool_fragment test_pool_lower_maximum test_pool_near_limits

# The rpf2 reserve runs repeat those of lpm4 on the same core with two ports,
# so they run with the runs of record under make capacity, outside CI
COCOTB_MODULES_rpf2 += test_rpf2_pool
COCOTB_RECORD_rpf2  += test_pool_reserve_c2 test_pool_reserve_lf2
