# =============================================================================
# test_lpm4_protocol.py : long entry suspension tests of the four-port build
# =============================================================================

import cocotb

import chn_protocol_cases as cases


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_pc_split_step(dut):
    await cases.split_step(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_pc_stale_group(dut):
    await cases.stale_group(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_pc_second_long(dut):
    await cases.second_long(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_pc_early_step(dut):
    await cases.early_step(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_pc_open_round(dut):
    await cases.open_round(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_pc_retire_round(dut):
    await cases.retire_round(dut)
