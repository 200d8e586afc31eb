# =============================================================================
# test_lpm4_steps.py : long entries in group steps, four-port build
# =============================================================================

import cocotb

import chn_step_cases as steps


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_long_over_chunks(dut):
    await steps.long_over_chunks(dut)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_long_with_vrf_burst(dut):
    await steps.long_with_vrf_burst(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_sustained_churn(dut):
    await steps.sustained_churn(dut)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_share_in_long_merge(dut):
    await steps.share_in_long_merge(dut)
