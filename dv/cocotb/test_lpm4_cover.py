# =============================================================================
# test_lpm4_cover.py : cover point cases of the four-port build
# =============================================================================

import cocotb

import chn_cover_cases as cases


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_cover_command_stall(dut):
    await cases.command_stall(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_cover_apb_reset(dut):
    await cases.apb_around_reset(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_cover_delta_full(dut):
    await cases.delta_full(dut)
