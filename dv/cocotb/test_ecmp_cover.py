# =============================================================================
# test_ecmp_cover.py : cover point cases of the ECMP resolver
# =============================================================================

import cocotb

import chn_ecmp_cover_cases as cases


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_cover_table_full(dut):
    await cases.table_full(dut)
