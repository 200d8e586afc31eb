# =============================================================================
# chn_lpm6_count_cases.py : IPv6 route count tests
# =============================================================================

import random

from chn_lpm6_cases import OK_ONLY, ROUTES_MASK, SETTLE, address_source, net, probe_addresses, start
from chn_lpm6_env import add, delete, modify
from chn_lpm6_merge_cases import idle_pools
from chn_lpm6_model import format_prefix, prefix_mask
from chn_lpm6_model import registers as reg
from chn_routes6 import SEEDS, below

QUEUE_DEPTH = 4
HALF_RANGE  = 1 << 17

# DELTA_OCC is read every POLL cycles, so the APB requester, which the
# testbench runs every cycle while it is busy, is idle most of the time. A
# merge takes a few hundred cycles.
POLL = 32

# The four ports offer 0.6 lookups a cycle, which leaves the merge engine free
# slots and keeps the testbench's share of the run time down
LOOKUP_RATE = 0.15


def wrapped(value):
    return (value + HALF_RANGE) % (2 * HALF_RANGE) - HALF_RANGE


class RouteCounts:
    """VRF_ROUTES of every VRF against the model once the delta buffer drains.

    An error is raised when a VRF's difference from the model changes, so a
    count that went wrong once is not reported again at every later reading,
    and at the end while any difference is left.
    """

    def __init__(self, env):
        self.env = env
        self.seen = [0] * env.num_vrf
        self.expected = [0] * env.num_vrf

    async def check(self, what, final=False):
        env = self.env
        await env.wait_merged(poll=POLL)
        for vrf in range(env.num_vrf):
            seen = await env.read(reg.vrf_routes(vrf)) & ROUTES_MASK
            expected = env.table.count(vrf)
            was = wrapped(self.seen[vrf] - self.expected[vrf])
            if wrapped(seen - expected) != was or (final and seen != expected):
                env.error(
                    f"{what}: VRF_ROUTES[{vrf}] reads {seen}, the model has {expected} "
                    f"(moved {wrapped(seen - self.seen[vrf]):+d}, the model {expected - self.expected[vrf]:+d})"
                )
            self.seen[vrf], self.expected[vrf] = seen, expected


async def burst(env, commands, window=QUEUE_DEPTH - 1):
    """Commands back to back, at most window of one VRF without a status, so no queue is full."""
    records = []
    for command in commands:
        while sum(env.records[seq].command.vrf == command.vrf for seq in env.outstanding) >= window:
            await env.cycles(1)
        records.append(await env.send(command, expect=OK_ONLY, wait=False))
    await env.drain_commands()
    return records


def remove_all(env):
    """Deletes of every route present, the shortest first."""
    return [delete(*key) for key in sorted(env.table.active())]


async def finish_counts(env, counts, what, chunk=8):
    """Every route deleted, the shortest first, a few at a time with a count after each; then the pools."""
    removals = remove_all(env)
    for first in range(0, len(removals), chunk):
        await burst(env, removals[first : first + chunk])
        await counts.check(f"{what}: {min(first + chunk, len(removals))} of {len(removals)} deletes at the end")
    await counts.check(f"{what}: every route deleted", final=True)
    await idle_pools(env, f"{what}: every route deleted", check_counts=False)
    await env.drain_commands()
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# Routes held only by longer routes of their own stage
# -----------------------------------------------------------------------------

# Covered route and the length of the routes that fill it
HIDDEN_SHAPES = (
    ("4600::/14", 16),
    ("2800::/5", 6),
    ("76fd:7000::/20", 21),
    ("3b41:9a07:c2e0::/44", 45),
    ("5d0c:13a2:88f4:c000::/50", 52),
    ("61f2:e48:d7b9:a503:4c1d:2e90:7000::/100", 101),
    ("2a07:91c4:e5a0:3d12:8f00:6b2c:14e7:9a3e/127", 128),
)

# Covered routes added once the routes that fill them have merged
ADDED_LAST = ("3b41:9a07:c2e0::/44", "61f2:e48:d7b9:a503:4c1d:2e90:7000::/100")


async def hidden_route_count(dut):
    """A route whose every position is held by longer routes of its stage, modified and deleted."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 40)
    counts = RouteCounts(env)

    for index, (text, length) in enumerate(HIDDEN_SHAPES):
        vrf = index % env.num_vrf
        outer_length, outer_prefix = net(text)
        outer = (vrf, outer_length, outer_prefix)
        inners = [(vrf, length, outer_prefix | part << (128 - length)) for part in range(1 << (length - outer_length))]
        addresses = probe_addresses(generator, [outer, *inners], per_route=4)
        env.all_ports(address_source(generator, addresses), valid_rate=LOOKUP_RATE)
        name = f"/{outer_length} under {len(inners)} /{length}s"

        # Added in either order
        fill = [add(*key, 1000 + 10 * index + number) for number, key in enumerate(inners)]
        if text not in ADDED_LAST:
            await burst(env, [add(*outer, 100 + index)])
            await env.wait_merged(poll=POLL)
            await burst(env, fill)
        else:
            await burst(env, fill)
            await env.wait_merged(poll=POLL)
            await burst(env, [add(*outer, 100 + index)])
        await counts.check(f"{name} added")

        # A new next hop, by add or modify
        rewrite = (add, modify)[index % 2]
        await burst(env, [rewrite(*outer, 200 + index)])
        await counts.check(f"{name}, the /{outer_length} given a new next hop")

        await burst(env, [delete(*outer)])
        await counts.check(f"{name}, the /{outer_length} deleted")

        await burst(env, [delete(*key) for key in inners])
        await counts.check(f"{name}, the /{length}s deleted")
    await finish_counts(env, counts, "hidden routes")


# -----------------------------------------------------------------------------
# Deletes whose fallback is an add not yet merged
# -----------------------------------------------------------------------------

# Inner and outer lengths, within one stage and across stages
PENDING_PAIRS = ((14, 12), (24, 16), (32, 20), (40, 33), (48, 40), (64, 60), (100, 24))

# Pairs that also take the fallback named by the CPU
NAMED_PAIRS = ((14, 12), (64, 60))

# One round at fixed addresses: inner, outer and far host route
FIXED_ROUND = ("74d4::/14", "74d0::/12", "f4d5:a0dd:5d8a:6f47:fefb:2bc:c9ed:8cf3/128")

LATE_OUTER  = "outer added after the delete"
NAMED_OUTER = "delete naming the pending outer"
DROP_OUTER  = "pending outer deleted as well"
NAMED_REUSE = "delete naming the pending outer, sent after an entry retired"
DROP_REUSE  = "pending outer deleted as well, sent after an entry retired"


def pending_phases(order, inner, outer, far, nh):
    """Bursts of commands behind far host routes, so that the rest stay pending.

    With LATE_OUTER the outer add commits after the delete, so the delta
    buffer makes it the delete's fallback. In the other orders the delete
    waits for the outer add's status, so the CPU names it while it is
    pending. The second burst of the reuse orders goes once the first host
    route has retired, so its entry is free while the outer add is pending.
    """
    if order == LATE_OUTER:
        return [[add(*far[0], nh), delete(*inner), add(*outer, nh + 1)]]
    removals = [delete(*inner)] + [delete(*outer)] * (order in (DROP_OUTER, DROP_REUSE))
    if order in (NAMED_OUTER, DROP_OUTER):
        return [[add(*far[0], nh), add(*outer, nh + 1)] + removals]
    return [[add(*far[0], nh), add(*far[1], nh + 2), add(*outer, nh + 1)], removals]


async def pending_round(env, generator, keys, order, nh):
    """One round from reset, so that each starts from an empty delta buffer.

    The pools are checked before the next reset clears them.
    """
    if env.table.commits:
        await env.reset()
        await env.cycles(SETTLE)
    counts = RouteCounts(env)
    inner, outer, *far = keys
    addresses = probe_addresses(generator, [inner, outer], per_route=4) + [(key[0], key[2]) for key in far] * 4
    env.all_ports(address_source(generator, addresses), valid_rate=LOOKUP_RATE)
    name = f"{format_prefix(inner[2], inner[1])} under /{outer[1]}, {order}"

    await burst(env, [add(*inner, nh)])
    await counts.check(f"{name}: /{inner[1]} added")

    phases = pending_phases(order, inner, outer, far, nh + 2)
    for number, commands in enumerate(phases):
        await burst(env, commands)
        occupancy = await env.occupancy()
        env.log.info("%s: DELTA_OCC %d once the statuses of burst %d are in", name, occupancy, number)
        if number + 1 < len(phases):
            while await env.occupancy() >= occupancy:
                await env.cycles(4)
    if occupancy < 2:
        env.error(f"{name}: DELTA_OCC {occupancy} after the last status, so the outer add was not left pending")
    await counts.check(name)

    await burst(env, remove_all(env))
    await counts.check(f"{name}: every route deleted", final=True)
    await idle_pools(env, f"{name}: every route deleted", check_counts=False)


def pending_keys(generator, vrf, inner_length, outer_length):
    """Inner and outer route of one region, and two far host routes."""
    region = (0x2 << 125) | generator.getrandbits(125)
    routes = [(vrf, length, region & prefix_mask(length)) for length in (inner_length, outer_length)]
    return routes + [(vrf, 128, (0x5 << 125) | generator.getrandbits(125)) for _ in range(2)]


async def pending_fallback_count(dut):
    """Deletes merged while the add that is their fallback is pending."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 41)
    rounds = [([(0, *net(text)) for text in FIXED_ROUND], LATE_OUTER)]
    rounds += [(pending_keys(generator, 1, *pair), LATE_OUTER) for pair in PENDING_PAIRS]
    for pair in NAMED_PAIRS:
        for order in (NAMED_OUTER, DROP_OUTER, NAMED_REUSE, DROP_REUSE):
            rounds.append((pending_keys(generator, 0, *pair), order))
    for index, (keys, order) in enumerate(rounds):
        await pending_round(env, generator, keys, order, 300 + 10 * index)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# Random commands on nested prefixes
# -----------------------------------------------------------------------------

# Region and the route lengths inside it: long routes and the rest of the
# level-1 stage, then stage tops and interiors further down
RANDOM_REGIONS = (
    ("5000::/7", (7, 8, 9, 10, 12)),
    ("3c80::/10", (10, 13, 15, 16, 17, 20, 21, 24)),
    ("2001:db8:a400::/40", (40, 41, 44, 45, 48, 49, 52)),
    ("2001:db8:77:1:8e00:2a00::/96", (96, 97, 100, 120, 121, 127, 128)),
)

RANDOM_SEED_OFFSETS = (42, 43)


def random_keys(env, generator, turn):
    """Each region in one VRF, the region's own prefix at each length and its sibling at that length.

    The regions change VRF from one turn to the next.
    """
    keys = []
    for index, (text, lengths) in enumerate(RANDOM_REGIONS):
        vrf = (index + turn) % env.num_vrf
        top, base = net(text)
        base = below(generator, base, top, 128)
        for length in lengths:
            keys.append((vrf, length, base & prefix_mask(length)))
            if length > top:
                keys.append((vrf, length, (base ^ 1 << (128 - length)) & prefix_mask(length)))
    return keys


def random_command(env, generator, keys):
    """An add or modify of an absent or present key, a delete of a present or absent one."""
    key = generator.choice(keys)
    nh = generator.randrange(1, 1 << 14)
    draw = generator.random()
    if env.table.route(*key) is None:
        return add(*key, nh) if draw < 0.8 else delete(*key)
    if draw < 0.25:
        return add(*key, nh)
    return modify(*key, nh) if draw < 0.45 else delete(*key)


async def route_count_random(dut, commands=70):
    """Bursts of random commands on nested prefixes, counts read whenever the buffer drains.

    Each seed draws its own region bases and commands, on top of the routes
    that the seeds before it left. Lookups draw from a generator of their
    own, so the commands do not depend on the design's timing.
    """
    env = await start(dut, "corners")
    counts = RouteCounts(env)
    traffic = random.Random(SEEDS["corners"] + 44)
    addresses = []
    for turn, offset in enumerate(RANDOM_SEED_OFFSETS):
        generator = random.Random(SEEDS["corners"] + offset)
        keys = random_keys(env, generator, turn)
        addresses += probe_addresses(generator, keys, per_route=1)
        env.all_ports(address_source(traffic, addresses), valid_rate=LOOKUP_RATE)

        sent = 0
        while sent < commands:
            size = min(commands - sent, generator.randint(2, 8))
            await burst(env, [random_command(env, generator, keys) for _ in range(size)])
            sent += size
            if generator.random() < 0.7:
                await counts.check(f"seed offset {offset}, {sent} commands")
    await finish_counts(env, counts, "random commands")


# -----------------------------------------------------------------------------
# Hidden routes torn down with the routes that hide them
# -----------------------------------------------------------------------------

# Covered route, the route above it, and whether the covered route is added
# again behind its own delete
TEARDOWN_SHAPES = (
    ("4600::/15",     None,            False),
    ("4600::/15",     "4600::/14",     False),
    ("7d01:db8::/31", None,            False),
    ("7d01:db8::/31", "7d01:db8::/30", False),
    ("4a00::/15",     None,            True),
    ("4a00::/15",     "4a00::/14",     True),
    ("7d01:dc0::/31", None,            True),
    ("7d01:dc0::/31", "7d01:dc0::/30", True),
)

# Added one at a time, the last two above the /48's node
INSERT_ROUTES = ("7c00::/10", "7c00::/12", "7c01:db8:1::/48", "7c01:db8::/29", "7c01:d80::/25")


def halves(key):
    vrf, length, prefix = key
    return [(vrf, length + 1, prefix | half << (127 - length)) for half in (0, 1)]


async def teardown_round(env, generator, counts, index, shape):
    """A covered route and both halves deleted in one burst behind a far host route.

    The halves' deletes go first: a delete of the covered route ahead of
    them would hold each of them until its status is in.
    """
    text, above_text, again = shape
    vrf = index % env.num_vrf
    covered = (vrf, *net(text))
    inners = halves(covered)
    above = [(vrf, *net(above_text))] if above_text else []
    host = (vrf, 128, (0x5 << 125) | generator.getrandbits(125))
    addresses = probe_addresses(generator, [*above, covered, *inners], per_route=4) + [(vrf, host[2])] * 4
    env.all_ports(address_source(generator, addresses), valid_rate=LOOKUP_RATE)
    name = f"vrf {vrf} {text} under both halves"
    if above:
        name += f" and over {above_text}"
    if again:
        name += ", added again behind its delete"

    if above:
        await burst(env, [add(*above[0], 400 + index)])
        await counts.check(f"{name}: the cover added")
    await burst(env, [add(*key, 500 + 10 * index + number) for number, key in enumerate([covered, *inners])])
    await counts.check(f"{name}: added")

    commands = [add(*host, 600 + index), *(delete(*key) for key in inners), delete(*covered)]
    if again:
        commands.append(add(*covered, 700 + index))
    await burst(env, commands, window=QUEUE_DEPTH)
    env.log.info("%s: DELTA_OCC %d once the statuses are in", name, await env.occupancy())
    await counts.check(f"{name}: torn down")

    await burst(env, remove_all(env))
    await counts.check(f"{name}: every route deleted")


async def insert_above_teardown(env, generator, counts, vrf=1):
    """Routes added above a deeper node one at a time, then deleted, the inserted ones first."""
    keys = [(vrf, *net(text)) for text in INSERT_ROUTES]
    env.all_ports(address_source(generator, probe_addresses(generator, keys, per_route=4)), valid_rate=LOOKUP_RATE)
    for key, text in zip(keys, INSERT_ROUTES):
        await burst(env, [add(*key, 800 + key[1])])
        await counts.check(f"{text} added")

    await burst(env, [delete(*key) for key in keys[3:]])
    await counts.check("the /29 and /25 above the /48 deleted")

    await burst(env, [delete(*key) for key in keys[2::-1]])
    await counts.check("the /48, /12 and /10 deleted")


async def teardown_count(dut):
    """Hidden routes deleted in one burst with the longer routes that hide them."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 45)
    counts = RouteCounts(env)
    for index, shape in enumerate(TEARDOWN_SHAPES):
        await teardown_round(env, generator, counts, index, shape)
    await insert_above_teardown(env, generator, counts)
    await finish_counts(env, counts, "teardown")
