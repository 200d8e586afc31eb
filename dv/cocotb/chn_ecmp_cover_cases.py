# =============================================================================
# chn_ecmp_cover_cases.py : directed cases for ECMP resolver cover points
# =============================================================================

from chn_ecmp_cases import BIG_GROUP, OK_ONLY, send_all, start
from chn_ecmp_model import CODE_FULL, create, destroy

TABLE_BUCKETS = 65536


async def table_full(dut):
    """CREATE until the bucket table is full, one more of the smallest size, then a reset with a status held."""
    env, _ = await start(dut, "reuse", 120000)
    groups = TABLE_BUCKETS // BIG_GROUP
    await send_all(env, [create(group, BIG_GROUP) for group in range(groups)], expect=OK_ONLY)
    await env.check_occupancy()

    await env.send(create(groups, 64), expect=(CODE_FULL,))
    await env.send(destroy(3), expect=OK_ONLY)
    await env.send(create(groups, 64), expect=OK_ONLY)
    await env.settle()
    await env.check_counters()

    # Reset while a status waits for sts_tready
    env.sts.pause = True
    await env.send(destroy(groups), wait=False)
    await env.cycles(200)
    await env.reset(cycles=3)
    env.sts.pause = False
    await env.send(create(groups, 64), expect=OK_ONLY)
    await env.settle()
    await env.check_occupancy()
    env.check()
