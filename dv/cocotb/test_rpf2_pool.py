# =============================================================================
# test_rpf2_pool.py : merge reserve tests of the two-port RPF build
# =============================================================================

import cocotb

import chn_pool_cases as pool


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_pool_reserve_c2(dut):
    await pool.reserve_c2(dut)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_pool_reserve_lf2(dut):
    await pool.reserve_lf2(dut)
