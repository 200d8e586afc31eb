# =============================================================================
# test_lpm4.py : top-level tests of the four-port build
# =============================================================================

import cocotb

import chn_cases as cases
import chn_model_cases as model_cases
import chn_review_cases as review


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_init_registers(dut):
    await cases.init_and_registers(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_small_table(dut):
    await cases.small_table_full_rate(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_churn(dut):
    await cases.churn(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_command_errors(dut):
    await cases.command_errors(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_default_route_under_load(dut):
    await cases.default_route_under_load(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_host_churn_under_slash8(dut):
    await cases.host_churn_under_slash8(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_delete_with_specifics(dut):
    await cases.delete_with_specifics(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_siblings(dut):
    await cases.siblings(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_modify_pending(dut):
    await cases.modify_pending(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_covering_change(dut):
    await cases.covering_change(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_quota_while_other_updates(dut):
    await cases.quota_while_other_updates(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    await cases.reset_mid_traffic(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_first_cycle(dut):
    await cases.reset_first_cycle(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_lookup_share(dut):
    await cases.lookup_share(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_fairness(dut):
    await cases.fairness(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_update_latency(dut):
    await cases.update_latency(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_delete_during_merge(dut):
    await cases.delete_during_merge(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_pool_fill_and_drain(dut):
    await cases.pool_fill_and_drain(dut)


# -----------------------------------------------------------------------------
# Design review cases
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_short_route_quota(dut):
    await review.short_route_quota(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_short_prefix_latency(dut):
    await review.short_prefix_latency(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_fallback_after_refusal(dut):
    await review.fallback_after_refusal(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_delete_shadow(dut):
    await review.delete_shadow(dut)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_pool_limit_full(dut):
    await review.pool_limit_full(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_vrf_enable_under_load(dut):
    await review.vrf_enable_under_load(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_delta_last_entry(dut):
    await review.delta_last_entry(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_delta_occ_decision(dut):
    await review.delta_occ_decision(dut)


# -----------------------------------------------------------------------------
# Model checking counterexamples
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_mc_lock(dut):
    await model_cases.lock(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_mc_withdraw(dut):
    await model_cases.withdraw(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_mc_back_to_back(dut):
    await model_cases.back_to_back(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_mc_default_fallback_late(dut):
    await model_cases.default_fallback_late(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_mc_default_fallback(dut):
    await model_cases.default_fallback(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_mc_dense_modify(dut):
    await model_cases.dense_modify(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_mc_reuse(dut):
    await model_cases.reuse(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_mc_retire_edge(dut):
    await model_cases.retire_edge(dut)
