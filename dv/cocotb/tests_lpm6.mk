# =============================================================================
# tests_lpm6.mk : top-level tests of the IPv6 engine
# =============================================================================

COCOTB_BUILDS          += lpm6
COCOTB_FILES_lpm6      := -f rtl/lpm6.f -f rtl/lpm6_sim.f
COCOTB_MODULES_lpm6    := test_lpm6
COCOTB_PARAMS_lpm6     := NUM_VRF=2 POOL_SHIFT=4
COCOTB_CORE_lpm6       := chn_lpm6_top

COCOTB_TESTS_lpm6 := test_init_registers test_pool_query_wait test_command_errors test_status_backpressure \
                     test_queue_full test_default_route_under_load test_small_table test_churn test_default_and_host \
                     test_host_churn_under_route test_branch_insert_and_collapse test_long_skip \
                     test_near_miss_paths test_covering_route test_dense_rewrite_stage15 test_stage15_dense_steps \
                     test_delete_with_specifics test_fallback_rewrite test_same_key_burst \
                     test_delta_full test_long_entry_steps test_quota_while_other_updates test_review_v6_1 \
                     test_review_v6_2 test_review_v6_3 test_review_v6_4 test_reset_mid_traffic \
                     test_reset_mid_merge test_reset_first_cycle test_reset_status_held test_lookup_share \
                     test_share_setting test_fairness \
                     test_update_latency test_sustained_updates test_mc6_collapse_cover test_mc6_new_node \
                     test_mc6_cover_before_retire test_mc6_reclaim test_insert_above_deeper \
                     test_insert_above_random test_collapse_pages test_path_delete_pages test_long_route_count \
                     test_fallback_count test_hidden_route_count test_pending_fallback_count \
                     test_route_count_random test_teardown_count

# Tests run again from a random start state of every flop and memory
COCOTB_RANDOM_INIT_lpm6 := test_reset_first_cycle test_small_table test_insert_above_random

# Tests run again from each of several random start states, for faults that
# show from some start states only
COCOTB_RANDOM_STATES_lpm6 := test_insert_above_deeper

# Runs that take longest, started first
COCOTB_SLOW_lpm6 := test_update_latency test_review_v6_4 test_churn test_sustained_updates test_review_v6_3 \
                    test_review_v6_1 test_review_v6_2

# Coverage runs: the testbenches of the update path and the allocator, and
# the short tests below, which reach the front end, the register block, the
# merge cases, the lookup paths and the reset points. The rest run only in the
# test target, because the top-level model runs no faster on Verilator than on
# the simulator. The tests of merge results, pages and route counts at the
# end of the test list stay out, because the runs below already reach the
# merge cases they drive and the coverage runs are over their time budget.
COVERAGE_RUNS_lpm6 := test_init_registers test_pool_query_wait test_command_errors test_queue_full \
                      test_reset_first_cycle test_reset_status_held test_long_skip test_covering_route \
                      test_stage15_dense_steps test_long_entry_steps test_reset_mid_traffic test_fairness
COVERAGE_SKIP_lpm6 := $(filter-out $(COVERAGE_RUNS_lpm6),$(COCOTB_TESTS_lpm6))

# The merge testbench stays on the simulator. Verilator inlines its table
# walks at every call, which gave 577 MB of C++ in 259 files, and the compile
# had built 14 of them when it was stopped after three minutes. The top-level
# runs above reach every line and cover point of the smoke testbench of the
# top, whose model costs as much to build as the top-level one, and of the
# lookup testbench, whose model took 108 CPU-seconds to build for a run of one.
COVERAGE_LEFT_OUT_UNITS += lpm6_merge lpm6_top lpm6_lookup
