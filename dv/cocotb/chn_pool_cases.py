# =============================================================================
# chn_pool_cases.py : page holds, quota and the merge reserve
# =============================================================================

import random

from chn_cases import SETTLE, address_source, all_ports, check_pools, load, route_addresses, wait_merged
from chn_env import Env, TestFailure, add, delete, make_command
from chn_model import CODE_FULL, CODE_OK, CODE_QUOTA, OP_ADD, OP_MODIFY, hold_pages
from chn_model import registers as reg
from chn_model.commands import NUM_POOLS, PAGE_WORDS, POOLS
from chn_routes import Churn, enterprise_table

SEEDS = {
    "quota_exact": 0x5EED0B01,
    "reserve_lf1": 0x5EED0B02,
    "reserve_lf3": 0x5EED0B03,
    "long_delete": 0x5EED0B04,
    "fragment": 0x5EED0B05,
    "lower_maximum": 0x5EED0B06,
    "near_limits": 0x5EED0B07,
    "reserve_c2": 0x5EED0B08,
    "reserve_lf2": 0x5EED0B09,
}

LF1, C2, LF2, C3, LF3 = range(NUM_POOLS)

DECIDED      = (CODE_OK, CODE_QUOTA, CODE_FULL)
OK_OR_FULL   = (CODE_OK, CODE_FULL)
STEP_WATCH   = 40000
FILL_WATCH   = 400000
NO_TRAFFIC   = 0.0


async def start(dut, name):
    env = Env(dut, SEEDS[name])
    await env.start()
    return env, random.Random(SEEDS[name] + 1)


async def quiesce(env, limit=FILL_WATCH):
    """Delta buffer empty and every reclaim done, so the pool registers are exact."""
    await wait_merged(env, limit=limit)
    await env.cycles(SETTLE)
    return await env.pool_state()


async def set_limit(env, vrf, pool, maximum=None, minimum=None):
    address = reg.pool_limit(vrf, pool)
    old = env.shadow[address]
    maximum = old >> 16 if maximum is None else maximum
    minimum = old & 0xFFFF if minimum is None else minimum
    await env.write(address, (min(maximum, 0xFFFF) << 16) | min(minimum, 0xFFFF))


async def restore_limits(env):
    for vrf in range(env.num_vrf):
        for pool in range(NUM_POOLS):
            address = reg.pool_limit(vrf, pool)
            await env.write(address, env.map[address].reset)


async def predicted_add(env, vrf, length, prefix, nh, state=None):
    """One add at a quiescent point, checked against the memory rule of the model."""
    state = state or await env.pool_state()
    code = state.decide(vrf, length)
    record = await env.send(add(vrf, length, prefix, nh), expect=(code,))
    return record, code


def describe(state, vrf):
    return ", ".join(
        f"{POOLS[pool]} owned {state.owned[vrf][pool]} held {state.held[vrf][pool]} free {state.free[pool]}"
        for pool in range(NUM_POOLS)
    )


async def usage_words(env, vrf, pool):
    return await env.read(reg.pool_usage(vrf, pool)) & 0xFFFF


async def check_maximum(env, vrf, pools=range(NUM_POOLS), what=""):
    """Owned pages never above the maximum in force when no maximum was lowered."""
    for pool in pools:
        used = await usage_words(env, vrf, pool)
        maximum = env.shadow[reg.pool_limit(vrf, pool)] >> 16
        if used > maximum:
            env.error(f"{what}: VRF {vrf} owns {used} {POOLS[pool]} words, above its maximum of {maximum}")


async def watch_free(env, pool, limit=STEP_WATCH):
    """Wait for the delta buffer to empty; returns the fewest free pages of the pool seen meanwhile."""
    begin = env.cycle
    lowest = None
    while True:
        free = (await env.read(reg.pool_free(pool)) & 0x1FFFF) // PAGE_WORDS[pool]
        lowest = free if lowest is None else min(lowest, free)
        if not await env.read(reg.DELTA_OCC) & 0x1FF:
            return lowest
        if env.cycle - begin > limit:
            raise TestFailure(f"delta buffer not empty {limit} cycles after the deletes")


def light_traffic(env, generator, keys, vrfs=(0, 1), rate=0.3):
    addresses = route_addresses(generator, keys, per_route=1)
    all_ports(env, address_source(env, generator, addresses, vrfs=vrfs), valid_rate=rate)


# -----------------------------------------------------------------------------
# Quota at the exact limit and the full rule at quiescent points
# -----------------------------------------------------------------------------


async def quota_exact(dut):
    env, generator = await start(dut, "quota_exact")
    base = {
        (0, 16, 0x0A010000): 1,
        (0, 24, 0x0A020300): 2,
        (0, 28, 0x0A030410): 3,
        (1, 24, 0x0A020300): 4,
        (1, 30, 0x0A050604): 5,
    }
    await load(env, base)
    probes = [(0, 16, 0x0A400000 | index << 16) for index in range(8)]
    probes += [(0, 24, 0x0A410000 | index << 8) for index in range(8)]
    probes += [(0, 28, 0x0A420000 | index << 8) for index in range(8)] + [(0, 4, 0x20000000), (0, 4, 0x30000000)]
    light_traffic(env, generator, list(base) + probes)

    # One pool at a time: the maximum one word short, exactly at the hold, then a second add
    cases = ((16, LF1, 0x0A400000, 1 << 16), (24, LF2, 0x0A410000, 1 << 8), (28, LF3, 0x0A420000, 1 << 8),
             (4, LF1, 0x20000000, 1 << 28))
    nh = 100
    for length, pool, first, step in cases:
        state = await quiesce(env)
        hold = hold_pages(length)[pool]
        fits = (state.owned[0][pool] + hold) * PAGE_WORDS[pool]
        await set_limit(env, 0, pool, maximum=fits - 1)
        before = [await env.read(reg.pool_usage(0, index)) for index in range(NUM_POOLS)]
        record, code = await predicted_add(env, 0, length, first, nh)
        if code != CODE_QUOTA:
            env.error(f"/{length} with the {POOLS[pool]} maximum one word short: the model gives {code}")
        after = [await env.read(reg.pool_usage(0, index)) for index in range(NUM_POOLS)]
        occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
        if after != before or occupancy:
            env.error(f"/{length} refused for quota changed POOL_USAGE {before} to {after}, DELTA_OCC {occupancy}")

        await set_limit(env, 0, pool, maximum=fits)
        state = await env.pool_state()
        expected = state.decide(0, length)
        fitting = await env.send(add(0, length, first, nh + 1), expect=(expected,), wait=False)
        second = await env.send(add(0, length, first + step, nh + 2), expect=(CODE_QUOTA,), wait=False)
        await env.drain_commands()
        held = (await env.read(reg.pool_usage(0, pool))) >> 16
        env.log.info(
            "/%d at the %s maximum of %d words: %s, then %s, %d words held after",
            length, POOLS[pool], fits, fitting.status.name, second.status.name, held,
        )
        if expected != CODE_OK:
            env.error(f"/{length} at the exact {POOLS[pool]} maximum: the model gives {expected}, not ok")
        if held > hold * PAGE_WORDS[pool]:
            env.error(f"{POOLS[pool]} holds {held} words after one ok add of /{length} and one refused")
        state = await quiesce(env)
        await check_maximum(env, 0, (pool,), f"/{length} at the exact maximum")
        nh += 3

        # A modify of the placed route needs a new hold again, so it is refused too when nothing is left
        record, code = await predicted_add(env, 0, length, first, nh, state)
        env.log.info("modify of the placed /%d after it retired: %s", length, record.status.name)
        if code == CODE_OK:
            await quiesce(env)
        await env.send(delete(0, length, first), expect=(CODE_OK,))
        await set_limit(env, 0, pool, maximum=env.map.pool_words[pool])

    # Full at the exact point: VRF 1's minimum pledges all but one or two free LF2 pages
    for spare, expected in ((2, CODE_OK), (1, CODE_FULL)):
        state = await quiesce(env)
        unmet = state.free[LF2] - spare
        minimum = (state.owned[1][LF2] + unmet) * PAGE_WORDS[LF2]
        await set_limit(env, 1, LF2, minimum=minimum)
        record, code = await predicted_add(env, 0, 24, 0x0A430000 | spare << 8, 120 + spare)
        env.log.info(
            "VRF 1 minimum of %d LF2 words with %d pages free: VRF 0 /24 %s, VRF 0 /16 next",
            minimum, state.free[LF2], record.status.name,
        )
        if code != expected:
            env.error(f"{spare} LF2 pages beyond VRF 1's unmet minimum: the model gives {code}, expected {expected}")
        await env.send(add(0, 16, 0x0A440000 | spare << 16, 130), expect=(CODE_OK,))
        await quiesce(env)
        for key in ((0, 24, 0x0A430000 | spare << 8), (0, 16, 0x0A440000 | spare << 16)):
            if env.table.route(*key) is not None:
                await env.send(delete(*key), expect=(CODE_OK,))
        await set_limit(env, 1, LF2, minimum=0)

    await restore_limits(env)
    await quiesce(env)
    await check_pools(env)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# Deletes that borrow the merge reserve
# -----------------------------------------------------------------------------


def dense_keys(vrf):
    base = 0x0B000000 | vrf << 16
    return [(vrf, 24, base | (2 * index + 1) << 8) for index in range(6)]


def group_keys(vrf):
    base = 0x0C000000 | vrf << 22
    return [(vrf, 16, base | (2 * index) << 16) for index in range(20)]


def lf2_keys(vrf):
    base = 0x0D000000 | vrf << 16
    return [(vrf, 24, base | (2 * index + 1) << 8) for index in range(66)]


def lf3_keys(vrf):
    base = 0x0E000100 | vrf << 16
    return [(vrf, 32, base | (2 * index + 1)) for index in range(66)]


NODES = {
    "dense chunk": (dense_keys, C2),
    "full LF1 segment": (group_keys, LF1),
    "full LF2 segment": (lf2_keys, LF2),
    "full LF3 segment": (lf3_keys, LF3),
}


class Blocks:
    """Aligned, disjoint prefixes handed out from one address range."""

    def __init__(self, prefix, length):
        self.free = [(prefix, length)]

    def take(self, length):
        candidates = [block for block in self.free if block[1] <= length]
        if not candidates:
            return None
        prefix, size = max(candidates, key=lambda block: (block[1], -block[0]))
        self.free.remove((prefix, size))
        while size < length:
            size += 1
            self.free.append((prefix | 1 << (32 - size), size))
        return prefix


async def fill_lf1(env, spare=1, most=60):
    """Long routes take one LF1 word per group until spare pages are left free.

    A page of 16 groups is 1/64 of one VRF's addresses, so the upper halves of
    both VRFs are used.
    """
    blocks = {vrf: Blocks(0x80000000, 1) for vrf in (0, 1)}
    placed = []
    for _ in range(most):
        state = await quiesce(env)
        room = state.free[LF1] - spare
        if room <= 0:
            break
        length = next(length for length in range(1, 7) if hold_pages(length)[LF1] <= room)
        choice = None
        for shorter in range(length, 7):
            for vrf in (0, 1):
                if choice is None and any(size <= shorter for _, size in blocks[vrf].free):
                    choice = (vrf, shorter)
        if choice is None:
            raise TestFailure("no address range left for the LF1 fill")
        vrf, length = choice
        prefix = blocks[vrf].take(length)
        record, code = await predicted_add(env, vrf, length, prefix, 2000 + len(placed), state)
        if code != CODE_OK:
            break
        placed.append(record.command.key)
    state = await quiesce(env)
    env.log.info("LF1 fill: %d long routes, %d LF1 pages free", len(placed), state.free[LF1])
    return placed, state


async def fill_lf3(env, spare=1, batch=48, vrf=0):
    """Host routes of one VRF, each in a /24 of its own, until spare LF3 pages are left free."""
    placed = []
    index = 0
    while True:
        state = await quiesce(env)
        if state.decide(vrf, 32) != CODE_OK or state.free[LF3] <= spare:
            break
        count = batch if state.free[LF3] > spare + 2 else 1
        routes = {}
        for _ in range(count):
            routes[(vrf, 32, 0x0F000001 | index << 8)] = 3000 + index % 10000
            index += 1
        records = await load(env, routes, expect=OK_OR_FULL)
        placed += [record.command.key for record in records if record.status.code == CODE_OK]
    record, code = await predicted_add(env, vrf, 32, 0x0F000001 | index << 8, 2999, state)
    if code == CODE_OK:
        placed.append(record.command.key)
    state = await quiesce(env)
    env.log.info("LF3 fill: %d host routes in VRF %d, %d LF3 pages free", len(placed), vrf, state.free[LF3])
    return placed, state


async def lending_deletes(env, what, pool, first_key, second_key):
    """Two deletes from a quiescent point whose steps must borrow the reserve of
    the pool; returns the pool registers before and after."""
    before = await quiesce(env)
    first = await env.send(delete(*first_key), expect=(CODE_OK,))
    second = await env.send(delete(*second_key), expect=(CODE_OK,))
    begin = env.cycle
    lowest = await watch_free(env, pool)
    after = await quiesce(env)
    env.log.info(
        "%s: deletes committed in %d and %d retired within %d cycles, %s free pages %d, "
        "at least %d during the steps, %d after",
        what, first.status_cycle, second.status_cycle, env.cycle - begin,
        POOLS[pool], before.free[pool], lowest, after.free[pool],
    )
    if lowest >= before.free[pool]:
        env.error(f"{what}: POOL_FREE[{pool}] never showed the reserve lent")
    for index in range(NUM_POOLS):
        if after.free[index] < before.free[index]:
            env.error(
                f"{what}: {POOLS[index]} free pages fell from "
                f"{before.free[index]} to {after.free[index]} over two deletes"
            )
    return before, after


async def reserve_deletes(dut, name, fill, rounds=2):
    env, generator = await start(dut, name)
    keys = {}
    for node, (make_keys, _) in NODES.items():
        for vrf in (0, 1):
            keys[(node, vrf)] = make_keys(vrf)
    routes = {key: 500 + index for index, key in enumerate(k for group in keys.values() for k in group)}
    await load(env, routes)
    await quiesce(env)

    placed, state = await fill(env)
    filled = LF1 if fill is fill_lf1 else LF3
    env.log.info("after the fill: %s", describe(state, 0))
    if state.free[filled] != 1:
        env.error(f"{POOLS[filled]} fill left {state.free[filled]} pages free, not only the reserve")
    probe = (0, 16, 0x0A7F0000) if filled == LF1 else (0, 32, 0x0A7F0101)
    record, code = await predicted_add(env, *probe, 2500, state)
    if code != CODE_FULL:
        env.error(f"an add with {POOLS[filled]} at its reserve is predicted {code}, not full")

    light_traffic(env, generator, list(routes)[:: 3])
    for round_index in range(rounds):
        for node, (_, pool) in NODES.items():
            # A top-class copy never fits in the VRF's own pages, so each step lends the reserve
            first_key = keys[(node, 0)][2 + 2 * round_index]
            second_key = keys[(node, 1)][3 + 2 * round_index]
            await lending_deletes(env, f"{node} round {round_index}", pool, first_key, second_key)
    state = await quiesce(env)
    record, code = await predicted_add(env, *probe, 2501, state)
    env.log.info("after the deletes, an add into %s answered %s", POOLS[filled], record.status.name)
    await env.drain_lookups()
    await check_pools(env)
    env.check()


async def reserve_lf1(dut):
    await reserve_deletes(dut, "reserve_lf1", fill_lf1)


async def reserve_lf3(dut):
    await reserve_deletes(dut, "reserve_lf3", fill_lf3)


# -----------------------------------------------------------------------------
# Copy-back of a chunk and of a level-2 leaf segment
# -----------------------------------------------------------------------------


def sparse_keys(node):
    """Three /24s of one /16: a one-word sparse chunk over a two-word LF2 segment."""
    return [(0, 24, 0x10000000 | node << 16 | (2 * index + 1) << 8) for index in range(3)]


def spread_keys(make_keys, node):
    """Keys of another node of the same shape in VRF 0, two /16s further on."""
    return [(0, length, prefix + (2 * node << 16)) for _, length, prefix in make_keys(0)]


def unit_routes(first, count, per_unit):
    """VRF 0 /24s at odd positions, per_unit of them in each /16 from index first on.

    Eight /16s share a level-1 group, so each add copies an LF1 segment of at
    most four words.
    """
    routes = {}
    for unit in range(first, first + count):
        block = 0x2000 + unit // 8 * 64 + unit % 8
        for index in range(per_unit):
            routes[(0, 24, block << 16 | (2 * index + 1) << 8)] = 4000 + unit % 8000
    return routes


async def slack_words(env, pool):
    """Words in VRF 0's pages that hold no block, while VRF 1 has none in the pool."""
    owned = await usage_words(env, 0, pool)
    live = await env.read(reg.pool_live(pool)) & 0x1FFFF
    return owned - live


async def pack_to_reserve(env, pool, big_unit):
    """VRF 0 fills its pages in the pool with no word to spare until one page
    beyond the reserve is free, then a VRF 1 /24 takes that page.

    Units of big_unit routes in a /16 take big_unit words of the pool, single
    /24s one word each (one sparse chunk, one LF2 word). Deletes of VRF 0 then
    find no own block of any class, so every copy borrows the reserve.
    """
    page = PAGE_WORDS[pool]
    unit = 0
    placed = 0
    while True:
        state = await quiesce(env)
        free = state.free[pool]
        slack = await slack_words(env, pool)
        if free <= 2 and slack == 0:
            break
        if free < 2:
            raise TestFailure(f"{POOLS[pool]} fill went past the last page with {slack} words to spare")
        if free > 3:
            count = max(1, (free - 3) * page // big_unit)
            count = min(count, 64 // big_unit or 1)
            routes = unit_routes(unit, count, big_unit)
        else:
            count = slack if slack else 1
            routes = unit_routes(unit, count, 1)
        unit += count
        records = await load(env, routes, window=2)
        placed += len(records)
    await env.send(add(1, 24, 0x30000100, 3999), expect=(CODE_OK,))
    state = await quiesce(env)
    env.log.info(
        "%s fill: %d VRF 0 routes in %d /16s with no word of VRF 0 unused, then a VRF 1 /24, %d %s pages free",
        POOLS[pool], placed, unit, state.free[pool], POOLS[pool],
    )
    return state


async def reserve_return(dut, name, pool, nodes, big_unit, rounds=2):
    env, generator = await start(dut, name)
    keys = {node: [make_keys(index) for index in range(2)] for node, make_keys in nodes.items()}
    every_key = [key for pair in keys.values() for group in pair for key in group]
    routes = {key: 500 + index for index, key in enumerate(every_key)}
    await load(env, routes)
    state = await pack_to_reserve(env, pool, big_unit)
    env.log.info("after the fill: %s", describe(state, 0))
    if state.free[pool] != 1:
        env.error(f"{POOLS[pool]} fill left {state.free[pool]} pages free, not only the reserve")
    probe = (0, 24, 0x0A7F0100)
    record, code = await predicted_add(env, *probe, 2500, state)
    if code != CODE_FULL:
        env.error(f"an add with {POOLS[pool]} at its reserve is predicted {code}, not full")

    light_traffic(env, generator, list(routes), vrfs=(0,))
    merges = await env.read(reg.MERGES)
    deletes = 0
    for round_index in range(rounds):
        for node in nodes:
            what = f"{node} round {round_index}"
            before, after = await lending_deletes(env, what, pool, keys[node][0][round_index],
                                                  keys[node][1][round_index])
            deletes += 2
            if after.free[pool] != before.free[pool]:
                env.error(
                    f"{what}: {POOLS[pool]} free pages went from {before.free[pool]} "
                    f"to {after.free[pool]}, so the reserve is not home"
                )

    # Every delete retired, none twice
    retired = (await env.read(reg.MERGES) - merges) & 0xFFFFFFFF
    if retired != deletes:
        env.error(f"MERGES rose by {retired} over {deletes} deletes")
    await env.drain_lookups()
    await check_pools(env)
    env.check()


async def reserve_c2(dut):
    nodes = {"sparse chunk": sparse_keys, "dense chunk": lambda node: spread_keys(dense_keys, node)}
    await reserve_return(dut, "reserve_c2", C2, nodes, big_unit=1)


async def reserve_lf2(dut):
    nodes = {"two-word LF2 segment": sparse_keys, "full LF2 segment": lambda node: spread_keys(lf2_keys, node)}
    await reserve_return(dut, "reserve_lf2", LF2, nodes, big_unit=32)


# -----------------------------------------------------------------------------
# A /8 delete in a VRF whose LF1 pages are full
# -----------------------------------------------------------------------------


async def long_delete(dut, spare=4):
    env, generator = await start(dut, "long_delete")
    slash8 = (0, 8, 0x0A000000)
    inner = {(0, 16, 0x0A000000 | (2 * index) << 16): 700 + index for index in range(20)}
    inner.update({(0, 16, 0x0A400000 | (4 * index) << 16): 720 + index for index in range(6)})
    inner.update({(0, 24, 0x0A800000 | index << 8): 740 + index for index in range(0, 40, 4)})
    other = {(1, 16, 0x0A000000 | (2 * index + 1) << 16): 760 + index for index in range(20)}
    other[(1, 8, 0x0A000000)] = 790
    await load(env, {slash8: 699, **inner, **other})
    await fill_lf1(env, spare=spare)

    # /10s fill the VRF's free LF1 words, then the one page they take, so no free block is left
    state = await quiesce(env)
    tens = Blocks(0x40000000, 2)
    free = state.free[LF1]
    extra = None
    for _ in range(96):
        record, code = await predicted_add(env, 0, 10, tens.take(10), 800, state)
        state = await quiesce(env)
        if code != CODE_OK:
            break
        if extra is None and state.free[LF1] < free:
            extra = PAGE_WORDS[LF1] - 1
        elif extra is not None:
            extra -= 1
            if not extra:
                break
    env.log.info("before the /8 delete: %s", describe(state, 0))

    near = [(0, 16, 0x0A000000 | (2 * index + 1) << 16) for index in range(6)]
    nearby_deletes = list(inner)[20:26]
    others = [(1, 16, 0x0A000000 | (2 * index + 1) << 16) for index in range(0, 20, 3)]
    light_traffic(env, generator, [slash8] + list(inner)[:8] + near + others)
    await env.cycles(100)

    removal = await env.send(delete(*slash8), expect=(CODE_OK,))
    sent = []
    for index in range(6):
        sent.append(await env.send(add(*near[index], 850 + index), expect=DECIDED, wait=False))
        sent.append(await env.send(delete(*nearby_deletes[index]), expect=(CODE_OK,), wait=False))
        key = others[index]
        command = delete(*key) if index % 2 else make_command(OP_MODIFY, *key, 870 + index)
        sent.append(await env.send(command, expect=DECIDED, wait=False))
        await env.cycles(generator.randrange(20, 120))
    await env.drain_commands()
    during = sum(1 for record in sent if record.status_cycle > removal.status_cycle)
    occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
    await wait_merged(env, limit=STEP_WATCH)
    env.log.info(
        "/8 delete committed in %d, %d commands committed after it (%s), DELTA_OCC %d when the last was answered, "
        "all retired by %d",
        removal.status_cycle, during,
        "/".join(f"{sum(1 for r in sent if r.status.code == code)} {name}" for code, name in
                 ((CODE_OK, "ok"), (CODE_QUOTA, "quota"), (CODE_FULL, "full"))),
        occupancy, env.cycle,
    )
    await env.cycles(SETTLE)
    await env.drain_lookups()
    await check_pools(env)
    env.check()


# -----------------------------------------------------------------------------
# Fragmented LF2 pages against the maximum
# -----------------------------------------------------------------------------


def segment_key(index):
    """A /24 alone in a /16, so its level-2 leaf segment is one word."""
    return (0, 24, 0x40000000 | index << 16 | 0x0100)


async def fragment(dut, pages=8, every=64):
    """The sequence at 1/8 of its size: 8 LF2 pages of one-word segments rather than 64."""
    env, generator = await start(dut, "fragment")
    maximum = pages * PAGE_WORDS[LF2]
    await set_limit(env, 0, LF2, maximum=maximum)

    placed = []
    index = 0
    while len(placed) < pages * every:
        state = await quiesce(env)
        await check_maximum(env, 0, (LF2,), "fill")
        if state.room(0, LF2) <= 0:
            record, code = await predicted_add(env, 0, *segment_key(index)[1:], 900, state)
            if code == CODE_OK:
                placed.append(record.command.key)
                index += 1
                continue
            break
        routes = {segment_key(index + offset): 900 + offset for offset in range(min(32, pages * every - len(placed)))}
        index += len(routes)
        records = await load(env, routes, expect=(CODE_OK, CODE_QUOTA, CODE_FULL))
        placed += [record.command.key for record in records if record.status.code == CODE_OK]
    state = await quiesce(env)
    env.log.info("fragment: %d one-word segments placed against %d LF2 words, %s", len(placed), maximum,
                 describe(state, 0))
    await check_maximum(env, 0, (LF2,), "after the fill")

    # Delete all but one of every 64
    survivors = placed[::every]
    doomed = [key for key in placed if key not in set(survivors)]
    for first in range(0, len(doomed), 32):
        for key in doomed[first:first + 32]:
            while len(env.outstanding) >= 4:
                await env.cycles(1)
            await env.send(delete(*key), expect=(CODE_OK,), wait=False)
        await env.drain_commands()
        await wait_merged(env, limit=FILL_WATCH)
        await check_maximum(env, 0, (LF2,), "deletes")
    state = await quiesce(env)
    env.log.info("fragment: %d segments left, %s", len(survivors), describe(state, 0))

    # Grow every surviving chunk, one add at a time, each checked against the model
    light_traffic(env, generator, survivors, vrfs=(0,), rate=0.2)
    answers = {CODE_OK: 0, CODE_QUOTA: 0, CODE_FULL: 0}
    for step in range(12):
        for survivor in survivors:
            prefix = survivor[2] & 0xFFFF0000 | (2 * step + 3) << 8
            record, code = await predicted_add(env, 0, 24, prefix, 950 + step, state)
            answers[code] += 1
            if code == CODE_OK:
                for _ in range(40):
                    await env.cycles(100)
                    await check_maximum(env, 0, (LF2,), f"growth step {step}")
                    if not await env.read(reg.DELTA_OCC) & 0x1FF:
                        break
                state = await quiesce(env)
        if not answers[CODE_OK] and step == 0:
            # The maximum allows nothing more, so one page of room lets the chunks grow until it is used
            await set_limit(env, 0, LF2, maximum=(state.owned[0][LF2] + 2) * PAGE_WORDS[LF2])
            state = await env.pool_state()
    state = await quiesce(env)
    env.log.info("fragment growth: %s, %s", answers, describe(state, 0))
    await check_maximum(env, 0, (LF2,), "after growth")
    await env.drain_lookups()
    await check_pools(env)
    env.check()


# -----------------------------------------------------------------------------
# A maximum lowered below usage under traffic
# -----------------------------------------------------------------------------


async def lower_maximum(dut, commands=120):
    env, generator = await start(dut, "lower_maximum")
    tables = {}
    for vrf in (0, 1):
        table, _ = enterprise_table("churn", vrf, 40, generator=random.Random(SEEDS["lower_maximum"] + vrf))
        tables.update(table)
    await load(env, tables)
    state = await quiesce(env)
    all_ports(env, address_source(env, generator, route_addresses(generator, list(tables), per_route=1),
                                  vrfs=(0, 1)), valid_rate=0.8)

    churner = Churn("churn", vrfs=(0, 1))
    lowered = None
    fresh = 0
    counts = {"quota": 0, "deletes": 0}
    for index in range(commands):
        if index == commands // 3:
            # Below usage in every pool the VRF uses, while commands are in flight
            for pool in range(NUM_POOLS):
                used = await usage_words(env, 0, pool)
                if used:
                    await set_limit(env, 0, pool, maximum=used - PAGE_WORDS[pool])
            lowered = env.apb_accesses[-1][0]
            env.log.info("VRF 0 maxima lowered below usage in cycle %d", lowered)
            await env.drain_commands()
        live = sorted(key for key in env.table.active() if key[0] == 0)
        if lowered is not None and env.cycle > lowered + 2 and index % 2 == 0:
            # A fresh VRF 0 key needs a new hold in LF1, above a maximum that is now below usage
            key = (0, 26, 0x64000000 | fresh << 8)
            fresh += 1
            record = await env.send(add(*key, 1000 + index), expect=(CODE_QUOTA,), wait=False)
            counts["quota"] += 1
        elif lowered is not None and live and index % 2 == 1:
            key = generator.choice(live)
            await env.send(delete(*key), expect=(CODE_OK,), wait=False)
            counts["deletes"] += 1
        else:
            kind, key, nh = churner.pick(set(env.table.active()))
            if key[0] == 0 and lowered is not None:
                continue
            command = add(*key, nh) if kind == "set" else delete(*key)
            await env.send(command, expect=DECIDED if kind == "set" else (CODE_OK,), wait=False)
        while len(env.outstanding) >= 4:
            await env.cycles(1)
        await env.cycles(generator.randrange(0, 60))
    await env.drain_commands()

    # The default route holds nothing, so it is still placed
    await env.send(add(0, 0, 0, 1090), expect=(CODE_OK,))
    state = await quiesce(env)
    env.log.info("lower maximum: %d adds refused for quota, %d deletes, then %s", counts["quota"],
                 counts["deletes"], describe(state, 0))
    record, code = await predicted_add(env, 0, 20, 0x65000000, 1091, state)
    await restore_limits(env)
    await quiesce(env)
    await env.drain_lookups()
    await check_pools(env)
    env.check()


# -----------------------------------------------------------------------------
# Long random run near the limits
# -----------------------------------------------------------------------------


async def near(env, state):
    """VRF 1 three pages above what it owns in every pool, so it meets quota. VRF 0 has room for a
    dozen holds, and VRF 1 pledges all but three free LF3 pages, so VRF 0 meets full in LF3 first."""
    for vrf in (0, 1):
        for pool in range(NUM_POOLS):
            room = 12 if vrf == 0 else 3
            await set_limit(env, vrf, pool, maximum=(state.owned[vrf][pool] + room) * PAGE_WORDS[pool])
    pledge = state.owned[1][LF3] + max(0, state.free[LF3] - 3)
    await set_limit(env, 1, LF3, minimum=pledge * PAGE_WORDS[LF3])


async def near_limits(dut, commands=900, window=6, checkpoint=150):
    env, generator = await start(dut, "near_limits")
    churner = Churn("churn", vrfs=(0, 1), add=0.6, modify=0.15)
    base = {}
    for vrf in (0, 1):
        table, sites = enterprise_table("churn", vrf, 60, generator=random.Random(SEEDS["near_limits"] + vrf))
        base.update(table)
        churner.sites[vrf] = sites
    await load(env, base)
    state = await quiesce(env)

    await near(env, state)

    def source():
        vrf = generator.randrange(2)
        return (vrf, churner.address(vrf))

    all_ports(env, source, valid_rate=0.7)
    env.set_status_backpressure(0.8)
    counts = {CODE_OK: 0, CODE_QUOTA: 0, CODE_FULL: 0}
    sets = []
    checked = 0
    for index in range(commands):
        while len(env.outstanding) >= window:
            await env.cycles(1)
        kind, key, nh = churner.pick(set(env.table.active()))
        if kind == "set":
            opcode = OP_MODIFY if key in env.table.active() and generator.random() < 0.5 else OP_ADD
            sets.append(await env.send(make_command(opcode, *key, nh), expect=DECIDED, wait=False))
        else:
            # A delete is never refused for memory, but its VRF's queue of 4 can be
            # full with six commands in flight (interface specification, section 5.4)
            await env.send(delete(*key), expect=OK_OR_FULL, wait=False)
        await env.cycles(generator.randrange(0, 40))

        if index % checkpoint == checkpoint - 1:
            # Exact prediction of the next add at a quiescent point
            await env.drain_commands()
            env.set_status_backpressure(1.0)
            state = await quiesce(env)
            kind, key, nh = churner.pick(set())
            if key[1]:
                await predicted_add(env, *key, nh or 1, state)
                checked += 1
            for vrf in (0, 1):
                await check_maximum(env, vrf, what=f"checkpoint {index}")
            await near(env, await quiesce(env))
            env.set_status_backpressure(0.8)
    await env.drain_commands()
    by_vrf = {vrf: {CODE_OK: 0, CODE_QUOTA: 0, CODE_FULL: 0} for vrf in (0, 1)}
    for record in sets:
        counts[record.status.code] += 1
        by_vrf[record.command.vrf][record.status.code] += 1
    env.log.info("near limits: ok, quota and full of each VRF %s", by_vrf)
    env.set_status_backpressure(1.0)
    await quiesce(env)
    occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
    env.log.info(
        "near limits: %d commands, adds and modifies ok %d quota %d full %d, %d predictions checked, "
        "DELTA_OCC %d at the end",
        commands, counts[CODE_OK], counts[CODE_QUOTA], counts[CODE_FULL], checked, occupancy,
    )
    if not counts[CODE_QUOTA] or not counts[CODE_FULL]:
        env.error("the run never met both quota and full, so the VRFs were not near their limits")
    await restore_limits(env)
    await env.drain_lookups()
    await check_pools(env)
    env.check()
