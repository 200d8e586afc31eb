# =============================================================================
# tests_ecmp.mk : top-level tests of the ECMP resolver
# =============================================================================

COCOTB_BUILDS          += ecmp
COCOTB_FILES_ecmp      := -f rtl/ecmp.f -f rtl/ecmp_sim.f
COCOTB_MODULES_ecmp    := test_ecmp
COCOTB_PARAMS_ecmp     :=
COCOTB_CORE_ecmp       := chn_ecmp_core

COCOTB_TESTS_ecmp := test_init_registers test_lookups_full_rate test_resilience test_remove_one_bucket_members \
                     test_refusals_leave_buckets test_every_group_live test_command_errors \
                     test_queue_full test_status_backpressure test_destroy_create_reuse test_reset_mid_command \
                     test_reset_first_cycle test_lookup_share test_member_change_time test_share_setting test_fairness

# Tests run again from a random start state of every flop and memory
COCOTB_RANDOM_INIT_ecmp := test_reset_first_cycle test_init_registers

# Long runs left out of the coverage runs. Shorter tests reach the same
# lines: test_resilience for the rewrite passes, test_command_errors for
# every refusal and test_destroy_create_reuse for the allocator.
COVERAGE_SKIP_ecmp := test_member_change_time test_every_group_live test_lookup_share

# Runs that take longest, started first
COCOTB_SLOW_ecmp := test_member_change_time test_every_group_live test_lookup_share test_remove_one_bucket_members \
                    test_resilience
