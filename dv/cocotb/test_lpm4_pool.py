# =============================================================================
# test_lpm4_pool.py : page holds and merge reserve tests of lpm4
# =============================================================================

import cocotb

import chn_pool_cases as pool


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_pool_quota_exact(dut):
    await pool.quota_exact(dut)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_pool_reserve_lf1(dut):
    await pool.reserve_lf1(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_pool_reserve_lf3(dut):
    await pool.reserve_lf3(dut)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_pool_reserve_c2(dut):
    await pool.reserve_c2(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_pool_reserve_lf2(dut):
    await pool.reserve_lf2(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_pool_long_delete(dut):
    await pool.long_delete(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_pool_fragment(dut):
    await pool.fragment(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_pool_lower_maximum(dut):
    await pool.lower_maximum(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_pool_near_limits(dut):
    await pool.near_limits(dut)
