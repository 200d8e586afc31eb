# =============================================================================
# test_ecmp.py : top-level tests of the ECMP resolver
# =============================================================================

import cocotb

import chn_ecmp_cases as cases


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_init_registers(dut):
    await cases.init_registers(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lookups_full_rate(dut):
    await cases.lookups_full_rate(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_resilience(dut):
    await cases.resilience(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_remove_one_bucket_members(dut):
    await cases.remove_from_one_bucket_members(dut)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_refusals_leave_buckets(dut):
    await cases.refusals_leave_buckets(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_every_group_live(dut):
    await cases.every_group_live(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_command_errors(dut):
    await cases.command_errors(dut)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_queue_full(dut):
    await cases.queue_full(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_status_backpressure(dut):
    await cases.status_backpressure(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_destroy_create_reuse(dut):
    await cases.destroy_create_reuse(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_mid_command(dut):
    await cases.reset_mid_command(dut)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_first_cycle(dut):
    await cases.reset_first_cycle(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lookup_share(dut):
    await cases.lookup_share(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_member_change_time(dut):
    await cases.member_change_time(dut)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_share_setting(dut):
    await cases.share_setting(dut)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_fairness(dut):
    await cases.fairness(dut)
