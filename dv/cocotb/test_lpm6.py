# =============================================================================
# test_lpm6.py : top-level tests of the IPv6 engine
# =============================================================================

import cocotb

import chn_lpm6_cases as cases
import chn_lpm6_count_cases as count_cases
import chn_lpm6_merge_cases as merge_cases


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_init_registers(dut):
    await cases.init_registers(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_pool_query_wait(dut):
    await cases.pool_query_wait(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_command_errors(dut):
    await cases.command_errors(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_status_backpressure(dut):
    await cases.status_backpressure(dut)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_queue_full(dut):
    await cases.queue_full(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_default_route_under_load(dut):
    await cases.default_route_under_load(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_small_table(dut):
    await cases.small_table_full_rate(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_churn(dut):
    await cases.churn(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_default_and_host(dut):
    await cases.default_and_host(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_host_churn_under_route(dut):
    await cases.host_churn_under_route(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_branch_insert_and_collapse(dut):
    await cases.branch_insert_and_collapse(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_long_skip(dut):
    await cases.long_skip(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_near_miss_paths(dut):
    await cases.near_miss_paths(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_covering_route(dut):
    await cases.covering_route(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_dense_rewrite_stage15(dut):
    await cases.dense_rewrite_stage15(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_stage15_dense_steps(dut):
    await cases.stage15_dense_steps(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_delete_with_specifics(dut):
    await cases.delete_with_specifics(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_fallback_rewrite(dut):
    await cases.fallback_rewrite(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_same_key_burst(dut):
    await cases.same_key_burst(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_delta_full(dut):
    await cases.delta_full(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_long_entry_steps(dut):
    await cases.long_entry_steps(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_quota_while_other_updates(dut):
    await cases.quota_while_other_updates(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_review_v6_1(dut):
    await cases.review_v6_1(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_review_v6_2(dut):
    await cases.review_v6_2(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_review_v6_3(dut):
    await cases.review_v6_3(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_review_v6_4(dut):
    await cases.review_v6_4(dut)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    await cases.reset_mid_traffic(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_reset_mid_merge(dut):
    await cases.reset_mid_merge(dut)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_first_cycle(dut):
    await cases.reset_first_cycle(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_reset_status_held(dut):
    await cases.reset_status_held(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_lookup_share(dut):
    await cases.lookup_share(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_share_setting(dut):
    await cases.share_setting(dut)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_fairness(dut):
    await cases.fairness(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_update_latency(dut):
    await cases.update_latency(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_sustained_updates(dut):
    await cases.sustained_updates(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_mc6_collapse_cover(dut):
    await cases.mc6_collapse_cover(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_mc6_new_node(dut):
    await cases.mc6_new_node(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_mc6_cover_before_retire(dut):
    await cases.mc6_cover_before_retire(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_mc6_reclaim(dut):
    await cases.mc6_reclaim(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_insert_above_deeper(dut):
    await merge_cases.insert_above_deeper(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_insert_above_random(dut):
    await merge_cases.insert_above_random(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_collapse_pages(dut):
    await merge_cases.collapse_pages(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_path_delete_pages(dut):
    await merge_cases.path_delete_pages(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_long_route_count(dut):
    await merge_cases.long_route_count(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_fallback_count(dut):
    await merge_cases.fallback_count(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_hidden_route_count(dut):
    await count_cases.hidden_route_count(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_pending_fallback_count(dut):
    await count_cases.pending_fallback_count(dut)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_route_count_random(dut):
    await count_cases.route_count_random(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_teardown_count(dut):
    await count_cases.teardown_count(dut)
