# =============================================================================
# test_lpm4.py : top-level tests of the four-port build
# =============================================================================

import cocotb

import chn_cases as cases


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
