# =============================================================================
# test_rpf2.py : top-level tests of the two-port RPF build
# =============================================================================

import cocotb

import chn_cases as cases
import chn_review_cases as review


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_init_registers(dut):
    await cases.init_and_registers(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_small_table(dut):
    await cases.small_table_full_rate(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_churn(dut):
    await cases.churn(dut, commands=200)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_default_route_under_load(dut):
    await cases.default_route_under_load(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    await cases.reset_mid_traffic(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_first_cycle(dut):
    await cases.reset_first_cycle(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_rpf_modes(dut):
    await cases.rpf_modes(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_lookup_share(dut):
    await cases.lookup_share(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_fairness(dut):
    await cases.fairness(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_rpf_table_init(dut):
    await review.rpf_table_init(dut)
