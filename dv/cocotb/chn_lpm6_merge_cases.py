# =============================================================================
# chn_lpm6_merge_cases.py : IPv6 merge tests of covers, pages and counts
# =============================================================================

import random

from chn_lpm6_cases import (
    OK_ONLY,
    SETTLE,
    address_source,
    at_rest,
    check_route_counts,
    finish,
    ip,
    net,
    probe_addresses,
    send_all,
    start,
    windows_covered,
)
from chn_lpm6_env import add, delete
from chn_lpm6_model import PoolState, prefix_mask
from chn_routes6 import SEEDS, below

GROUP_BITS = 10


def departures(generator, vrf, length, prefix, shallow, per_bit=1):
    """Addresses that follow prefix below bit shallow and leave it at each later bit."""
    addresses = []
    for bit in range(shallow, length):
        shift = 127 - bit
        for _ in range(per_bit):
            agree = prefix & prefix_mask(bit)
            addresses.append((vrf, agree | (~prefix & 1 << shift) | generator.getrandbits(shift)))
    return addresses


async def idle_pools(env, what, check_counts=True):
    """No route left in any VRF: every pool reads its reset figures."""
    state = await at_rest(env, check_counts)
    idle = PoolState.empty(env.num_vrf, env.pool_shift, *env.regs.fractions())
    for problem in state.differences(idle):
        env.error(f"{what}: {problem}")


# -----------------------------------------------------------------------------
# Routes inserted above deeper nodes
# -----------------------------------------------------------------------------

INSERT_DEEP    = "54fa:d4b0:2729:696d:5ad9:5553:7e00::/103"
INSERT_SHALLOW = "54fa:d4b0:2720::/43"
INSERT_MISS    = "54fa:d4b0:2729:696d:5aed:285:af0a:8376"


async def insert_above_deeper(dut, vrf=1, watch=2500):
    """A /43 committed right behind a /103 below it, looked up through both retirements."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 25)
    deep, shallow = net(INSERT_DEEP), net(INSERT_SHALLOW)
    keys = [(vrf, *deep), (vrf, *shallow)]
    addresses = departures(generator, vrf, *deep, shallow[0], per_bit=2)
    addresses += probe_addresses(generator, keys, per_route=8) + [(vrf, ip(INSERT_MISS))] * 8
    env.all_ports(address_source(generator, addresses))
    await env.cycles(SETTLE)

    first = await env.send(add(vrf, *deep, 12547), expect=OK_ONLY, wait=False)
    second = await env.send(add(vrf, *shallow, 13959), expect=OK_ONLY, wait=False)
    await env.drain_commands()
    await env.wait_merged(poll=8)
    env.log.info("/103 committed in cycle %d, /43 in %d, both retired by %d", first.status_cycle, second.status_cycle, env.cycle)
    await env.cycles(watch)
    await windows_covered(env, [first.status_cycle, second.status_cycle])
    await at_rest(env)
    await finish(env)


# Lengths of the shallow route, and the range of the deep one below it
INSERT_SHAPES = ((43, 97, 112), (46, 60, 128), (76, 84, 128), (11, 17, 24), (32, 33, 48))


async def insert_above_random(dut, siblings=2, watch=600):
    """Shallow routes committed above deeper ones while other routes of their groups merge."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 26)
    commits = []
    everything = []
    for index, (shallow, lowest, highest) in enumerate(INSERT_SHAPES):
        vrf = index % env.num_vrf
        region = generator.getrandbits(128) & prefix_mask(shallow)
        lengths = [generator.randint(lowest, highest)] + [generator.randint(shallow + 1, highest) for _ in range(siblings)]
        keys = [(vrf, length, below(generator, region, shallow, length)) for length in lengths]
        addresses = probe_addresses(generator, keys + [(vrf, shallow, region)], per_route=4)
        for key in keys:
            addresses += departures(generator, *key, shallow)
        everything += addresses
        env.all_ports(address_source(generator, addresses))

        # The deep route alone first, then the rest back to back
        commits += await send_all(env, [add(*keys[0], 100 + index)])
        if generator.random() < 0.5:
            await env.wait_merged(poll=8)
        commands = [add(vrf, shallow, region, 200 + index)] + [add(*key, 300 + index) for key in keys[1:]]
        generator.shuffle(commands)
        records = [await env.send(command, expect=OK_ONLY, wait=False) for command in commands]
        await env.drain_commands()
        commits += [record.status_cycle for record in records]
        await env.wait_merged(poll=8)
        await env.cycles(watch)

    # Every route deleted in a random order, so nodes collapse under lookups
    env.all_ports(address_source(generator, everything))
    removals = [delete(*key) for key in sorted(env.table.active())]
    generator.shuffle(removals)
    commits += await send_all(env, removals, gap=(0, 300))
    await windows_covered(env, commits)
    await idle_pools(env, "every inserted route deleted")
    await finish(env)


# -----------------------------------------------------------------------------
# Pages of nodes that leave the trie
# -----------------------------------------------------------------------------

COLLAPSE_DEEP    = "648f:534d:ebe7:3434:7c56:bd26:7000::/100"
COLLAPSE_SIBLING = "648f:534d:ebe7:3434:8c56:bd26:7000::/100"
COLLAPSE_SHALLOW = "648f:534d:ebe7::/48"


async def delete_in_order(env, vrf, routes, order, what):
    """From reset, add routes one merge at a time, delete them in the order given, then check the idle pools.

    The reset keeps a page lost by one order out of the check of the next.
    """
    if env.table.commits:
        await env.reset()
        await env.cycles(SETTLE)
    for index, key in enumerate(routes):
        await send_all(env, [add(vrf, *key, 40 + index)])
        await env.wait_merged(poll=8)
    await send_all(env, [delete(vrf, *key) for key in order])
    await idle_pools(env, what)


async def collapse_pages(dut, vrf=0):
    """A /48 held only as its child's cover, deleted before and after the child, alone and above a branch node."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 27)
    deep, sibling, shallow = net(COLLAPSE_DEEP), net(COLLAPSE_SIBLING), net(COLLAPSE_SHALLOW)
    keys = [(vrf, *deep), (vrf, *sibling), (vrf, *shallow)]
    addresses = probe_addresses(generator, keys) + departures(generator, vrf, *deep, shallow[0])
    env.all_ports(address_source(generator, addresses), valid_rate=0.5)
    await env.cycles(SETTLE)

    await delete_in_order(env, vrf, [deep, shallow], [shallow, deep], "/48 deleted before its /100")
    await delete_in_order(env, vrf, [deep, shallow], [deep, shallow], "/100 deleted before its /48")

    # A branch node between the /48 and the two /100s
    await delete_in_order(env, vrf, [deep, sibling, shallow], [shallow, deep, sibling], "/48 first over a branch node")
    await delete_in_order(env, vrf, [deep, sibling, shallow], [deep, shallow, sibling], "/48 second over a branch node")
    await finish(env)


PATH_LENGTHS = (24, 40, 48, 56, 64, 80, 104, 128)


async def path_delete_pages(dut, rounds=2, vrf=1):
    """Routes at stage boundaries of one path, added and deleted in random orders."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 28)
    host = (0x2 << 124) | generator.getrandbits(124)
    routes = [(length, host & prefix_mask(length)) for length in PATH_LENGTHS]
    addresses = probe_addresses(generator, [(vrf, *key) for key in routes])
    addresses += departures(generator, vrf, 128, host, PATH_LENGTHS[0])
    env.all_ports(address_source(generator, addresses), valid_rate=0.5)
    for index in range(rounds):
        added = generator.sample(routes, len(routes))
        order = generator.sample(routes, len(routes))
        env.log.info("round %d: added /%s, deleted /%s", index, [key[0] for key in added], [key[0] for key in order])
        await delete_in_order(env, vrf, added, order, f"round {index}, deletes /{'/'.join(str(key[0]) for key in order)}")
    await finish(env)


# -----------------------------------------------------------------------------
# Route counts after fallback writes
# -----------------------------------------------------------------------------


def group_prefix(long_length, long_prefix, length, group, generator):
    """A prefix of length inside the long route and inside its level-1 group number group."""
    prefix = long_prefix | group << (128 - GROUP_BITS)
    return below(generator, prefix, GROUP_BITS, length) if length > GROUP_BITS else prefix & prefix_mask(length)


# Long route, length of the level-1 route inside it, its group within the long
# route and the cycles from the long route's status to the delete
LONG_ROUNDS = (
    ("2080::/9", 12, 1, (100, 300)),
    ("2080::/9", 12, 0, (100, 300)),
    # Both steps of a /9 can end within 100 cycles of its status
    ("2080::/9", 12, 1, (10, 60)),
    ("6c00::/6", 10, 15, (100, 300)),
    ("6c00::/6", 13, 9, (100, 300)),
    ("6c00::/6", 16, 15, (100, 300)),
)


async def long_route_count(dut, vrf=0):
    """A level-1 route deleted, back to its long cover, while the cover's group steps are under way."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 29)
    addresses = probe_addresses(generator, [(vrf, *net(text)) for text in ("2080::/9", "6c00::/6")], per_route=16)

    for index, (text, length, group, delay) in enumerate(LONG_ROUNDS):
        long_key = net(text)
        inner = (length, group_prefix(*long_key, length, group, generator))
        env.all_ports(address_source(generator, addresses + probe_addresses(generator, [(vrf, *inner)], per_route=8)))
        await send_all(env, [add(vrf, *inner, 500 + index)])
        await env.wait_merged(poll=8)
        await send_all(env, [add(vrf, *long_key, 600 + index)])
        await env.cycles(generator.randint(*delay))
        await send_all(env, [delete(vrf, *inner)])
        env.log.info("round %d: DELTA_OCC %d after the delete of the /%d", index, await env.occupancy(), length)
        await env.wait_merged(poll=8)
        await check_route_counts(env, f"/{long_key[0]} with a /{length} in group {group} deleted during its steps")

        await send_all(env, [delete(vrf, *long_key)])
        await env.wait_merged(poll=8)
        await check_route_counts(env, f"/{long_key[0]} deleted after round {index}")
    await idle_pools(env, "every long route deleted")
    await finish(env)


# Inner and outer lengths of one stage, and across the level-1 stage
FALLBACK_PAIRS = ((16, 14), (24, 20), (64, 60), (16, 12), (48, 44))


async def fallback_count(dut, vrf=1):
    """A delete kept pending while a route above it commits, so the delete's fallback is written before that route merges."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 30)
    base = (0x3 << 125) | generator.getrandbits(125)
    for index, (inner, outer) in enumerate(FALLBACK_PAIRS):
        region = below(generator, base, 8, 128)
        inner_key, outer_key = (inner, region & prefix_mask(inner)), (outer, region & prefix_mask(outer))
        keys = [(vrf, *inner_key), (vrf, *outer_key)]
        env.all_ports(address_source(generator, probe_addresses(generator, keys, per_route=4)), valid_rate=0.5)
        await send_all(env, [add(vrf, *inner_key, 700 + index)])
        await env.wait_merged(poll=8)

        # A host route far away goes first, so the delete is still pending when the route above it commits
        blocker = (128, 0x7 << 125 | generator.getrandbits(125))
        for command in (add(vrf, *blocker, 900 + index), delete(vrf, *inner_key), add(vrf, *outer_key, 800 + index)):
            await env.send(command, expect=OK_ONLY, wait=False)
        await env.drain_commands()
        env.log.info("pair %d: DELTA_OCC %d after the /%d commit", index, await env.occupancy(), outer)
        await env.wait_merged(poll=8)
        await check_route_counts(env, f"/{outer} committed over a pending delete of a /{inner} inside it")
        await send_all(env, [delete(vrf, *outer_key), delete(vrf, *blocker)])
    await idle_pools(env, "every route deleted")
    await finish(env)
