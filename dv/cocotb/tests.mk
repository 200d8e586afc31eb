# =============================================================================
# tests.mk : top-level tests of both builds
# =============================================================================

COCOTB_TESTS_lpm4 := test_init_registers test_small_table test_churn test_command_errors \
                     test_default_route_under_load test_host_churn_under_slash8 test_delete_with_specifics \
                     test_siblings test_modify_pending test_covering_change test_quota_while_other_updates \
                     test_reset_mid_traffic test_reset_first_cycle test_lookup_share test_fairness \
                     test_update_latency test_delete_during_merge test_pool_fill_and_drain \
                     test_short_route_quota test_short_prefix_latency test_fallback_after_refusal \
                     test_delete_shadow test_pool_limit_full test_vrf_enable_under_load test_delta_last_entry \
                     test_delta_occ_decision \
                     test_mc_lock test_mc_withdraw test_mc_back_to_back test_mc_default_fallback_late \
                     test_mc_default_fallback test_mc_dense_modify test_mc_reuse test_mc_retire_edge
COCOTB_TESTS_rpf2 := test_init_registers test_small_table test_churn test_default_route_under_load \
                     test_reset_mid_traffic test_reset_first_cycle test_rpf_modes test_lookup_share \
                     test_fairness test_rpf_table_init

# Long runs left out of the coverage runs, which repeat the suite on another
# simulator. They still run in the test target. Shorter tests reach the same
# lines: test_long_over_chunks (lpm4) and the protocol cases for group steps,
# test_pool_reserve_lf1 for the reserve, the rpf2 test_churn for churn. For the
# lpm4 runs from test_short_prefix_latency on this was measured: on the RTL at
# the landing of the ECMP resolver, the other lpm4 runs reached every line and
# branch that they reached. The C2 and LF2 reserve runs spend most of their
# cycles filling the pools, and were left out for their time without such a
# measurement, so the copy-back lines they reach may count as missed.
COVERAGE_SKIP_lpm4 := test_sustained_churn test_long_with_vrf_burst test_share_in_long_merge \
                      test_pool_fragment test_pool_reserve_lf3 test_short_prefix_latency test_pool_near_limits \
                      test_pool_long_delete test_mc_withdraw test_short_route_quota test_churn test_mc_reuse \
                      test_delete_shadow test_update_latency test_pool_reserve_c2 test_pool_reserve_lf2
COVERAGE_SKIP_rpf2 := test_share_in_long_merge

# Runs that take longest, started first, in the order of their last measured
# times
COCOTB_SLOW_lpm4 := test_pool_reserve_lf2 test_sustained_churn test_pool_limit_full test_pool_reserve_c2 \
                    test_long_with_vrf_burst test_pool_reserve_lf3 \
                    test_share_in_long_merge test_pool_fragment test_short_prefix_latency test_long_over_chunks \
                    test_pool_near_limits test_pool_reserve_lf1 test_pc_early_step test_pool_long_delete test_churn \
                    test_short_route_quota
COCOTB_SLOW_rpf2 := test_share_in_long_merge test_churn

# Runs of record under make capacity, with their long measurement runs at the
# length of the figures of record. The test lists add rpf2's repeats of lpm4
# runs, which run there at their suite length.
COCOTB_RECORD_lpm4 := test_sustained_churn
COCOTB_RECORD_rpf2 := test_sustained_churn
