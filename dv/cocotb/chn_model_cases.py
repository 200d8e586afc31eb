# =============================================================================
# chn_model_cases.py : model checking counterexample tests
# =============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chn_cases import OK_ONLY, load, wait_merged
from chn_env import TestFailure, Env, add, delete, format_address, make_command, read_bit
from chn_model import CODE_OK, CODE_QUOTA, OP_MODIFY, hold_pages
from chn_model.commands import PAGE_WORDS
from chn_model import registers as reg

SEEDS = {
    "lock": 0x5EED0A01,
    "withdraw": 0x5EED0A02,
    "back_to_back": 0x5EED0A03,
    "fallback_late": 0x5EED0A04,
    "fallback": 0x5EED0A05,
    "dense_modify": 0x5EED0A06,
    "reuse": 0x5EED0A07,
    "retire_edge": 0x5EED0A08,
}

C2, LF2 = 1, 2

SLASH8      = 0x0A000000
SLASH24     = 0x0A010200
IN_SLASH8   = 0x0A020001
IN_SLASH24  = 0x0A010203
OUTSIDE     = 0xC0000201
STATUS_WAIT = 40000
SETTLE      = 300


def miss():
    return (False, 0, 0)


def route(nh, length):
    return (True, nh, length)


def modify(vrf, length, prefix, nh):
    return make_command(OP_MODIFY, vrf, length, prefix, nh)


async def start(dut, name):
    env = Env(dut, SEEDS[name])
    await env.start()
    return env, random.Random(SEEDS[name] + 1)


# -----------------------------------------------------------------------------
# Lookup load and window checks
# -----------------------------------------------------------------------------


class Accepts:
    """Accept cycle of every lookup the scoreboard checks, by (vrf, address)."""

    def __init__(self, env):
        self.cycles = {}
        check = env.expect

        def expect(lookup, accept):
            self.cycles.setdefault((lookup.vrf, lookup.addr), []).append(accept)
            return check(lookup, accept)

        env.expect = expect

    def within(self, vrf, address, first, last):
        return sorted({cycle for cycle in self.cycles.get((vrf, address), ()) if first <= cycle <= last})


def pair_source(generator, pairs):
    """Lookups drawn from weighted (vrf, address) pairs."""

    def source():
        return generator.choice(pairs)

    return source


def full_load(env, generator, pairs):
    for port in range(env.ports):
        env.traffic(port, pair_source(generator, pairs))


class Windows:
    """Stated results over cycle ranges, checked against the model and for coverage."""

    def __init__(self, env, accepts):
        self.env = env
        self.accepts = accepts
        self.entries = []

    def expect(self, name, vrf, address, first, last, result):
        self.entries.append((name, vrf, address, first, last, result))

    def change_points(self, vrf, first, last):
        """The first cycle of the window and every cycle in it that follows a commit of the VRF."""
        points = {first}
        for (key_vrf, _, _), history in self.env.table.routes.items():
            if key_vrf == vrf:
                points.update(cycle + 1 for cycle, _ in history.changes if first < cycle + 1 <= last)
        return sorted(points)

    def check(self, end):
        env = self.env
        for name, vrf, address, first, last, result in self.entries:
            last = end if last is None else last
            if last < first:
                env.error(f"{name}: empty window {first}..{last}")
                continue
            for cycle in self.change_points(vrf, first, last):
                model = env.table.lookup(vrf, address, cycle)
                if model != result:
                    env.error(
                        f"{name}: the model gives {model} for vrf {vrf} {format_address(address)} "
                        f"in cycle {cycle}, the case states {result}"
                    )
                    break
            if not self.accepts.within(vrf, address, first, last):
                env.error(f"{name}: no lookup of {format_address(address)} accepted in cycles {first}..{last}")


async def finish(env, windows):
    """Drain the delta buffer, check the addresses again and close every window."""
    await wait_merged(env)
    drained = env.cycle
    await env.cycles(SETTLE)
    await env.drain_lookups()
    for key in windows.accepts.cycles:
        if not windows.accepts.within(*key, drained, env.cycle):
            env.error(f"vrf {key[0]} {format_address(key[1])} not looked up after DELTA_OCC read 0")
    windows.check(env.cycle)
    env.check()


# -----------------------------------------------------------------------------
# Status and occupancy helpers
# -----------------------------------------------------------------------------


class StatusGate:
    """Direct control of sts_tready, with the stream sink parked."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def close(self):
        # The stream sink drives tready on every edge until it sleeps, so it is paused and left asleep first
        self.env.sts.pause = True
        await self.env.cycles(2)
        self.dut.sts_tready.value = 0

    async def wait_valid(self, limit=STATUS_WAIT):
        begin = self.env.cycle
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if read_bit(self.dut.sts_tvalid):
                break
            if self.env.cycle - begin > limit:
                raise TestFailure(f"no status offered within {limit} cycles")
        await RisingEdge(self.dut.clk)

    async def pulse(self):
        """Ready for exactly one cycle, entered on a rising edge."""
        self.dut.sts_tready.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.sts_tready.value = 0

    async def open(self):
        self.dut.sts_tready.value = 1
        self.env.sts.pause = False


async def occupancy(env):
    value = await env.read(reg.DELTA_OCC) & 0x1FF
    return env.apb_accesses[-1][0], value


async def trace_occupancy(env, limit=60000):
    """Back-to-back DELTA_OCC reads until it reads 0, as (cycle, occupancy)."""
    begin = env.cycle
    samples = []
    while True:
        samples.append(await occupancy(env))
        if samples[-1][1] == 0:
            return samples
        if env.cycle - begin > limit:
            raise TestFailure(f"DELTA_OCC still {samples[-1][1]} after {limit} cycles")


def drop_cycle(samples, level, after=-1):
    """First sampled cycle after a given one at which occupancy is at or below level."""
    previous = after
    for cycle, value in samples:
        if cycle <= after:
            continue
        if value <= level:
            return previous, cycle
        previous = cycle
    return None


async def send_at(env, cycle, command, expect):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)
    return await env.send(command, expect=expect, wait=False)


def check_ok(env, *records):
    for record in records:
        if record.status is None or record.status.code != CODE_OK:
            env.error(f"{record.command}: answered {record.status.name if record.status else 'nothing'}, expected ok")


# -----------------------------------------------------------------------------
# MC-1: status held between two commands on one key
# -----------------------------------------------------------------------------


async def lock(dut, rounds=2, hold=200):
    env, generator = await start(dut, "lock")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    gate = StatusGate(env)
    full_load(env, generator, [(0, OUTSIDE), (0, IN_SLASH24), (0, IN_SLASH24 + 0x100)])
    await env.cycles(50)

    for length, prefix, address in ((0, 0, OUTSIDE), (24, SLASH24, IN_SLASH24)):
        for round_index in range(rounds):
            name = f"lock /{length} round {round_index}"
            await gate.close()
            first = await env.send(add(0, length, prefix, 1), wait=False)
            second = await env.send(modify(0, length, prefix, 2), wait=False)
            await gate.wait_valid()
            await env.cycles(20)
            await gate.pulse()
            await env.cycles(1)
            if first.status is None:
                raise TestFailure(f"{name}: the first status did not transfer in the one ready cycle")
            await env.cycles(hold - 10)
            _, held = await occupancy(env)
            while env.cycle < first.status_cycle + hold:
                await env.cycles(1)
            if second.status is not None:
                env.error(f"{name}: the second status transferred while sts_tready was low")
            await gate.open()
            await env.wait_status(second.command.seq)
            check_ok(env, first, second)
            c1, c2 = first.status_cycle, second.status_cycle
            env.log.info("%s: statuses in cycles %d and %d, DELTA_OCC %d at the end of the hold", name, c1, c2, held)
            if c2 - c1 < hold:
                env.error(f"{name}: statuses {c2 - c1} cycles apart, the hold was {hold}")
            windows.expect(name + " first", 0, address, c1 + 1, c2, route(1, length))
            await wait_merged(env)
            await env.cycles(100)
            windows.expect(name + " second", 0, address, c2 + 1, env.cycle, route(2, length))

    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-2: modify swept around the hand-off of its entry
# -----------------------------------------------------------------------------


async def busy_vrf1(env, generator, count):
    """Specifics of VRF 1 in distinct /16 blocks under 10.0.0.0/8."""
    blocks = generator.sample(range(2, 256), count)
    routes = {}
    for index, block in enumerate(blocks):
        routes[(1, 24, SLASH8 | block << 16 | generator.randrange(256) << 8)] = 40 + index
    await load(env, routes)
    await env.send(add(1, 8, SLASH8, 5), expect=OK_ONLY)
    await wait_merged(env)
    return routes


async def withdraw_round(env, nh_vrf1, target_offset=None):
    """VRF 1 /8 modified and VRF 0 /24 set, then the /24 modify sent target_offset cycles after the /8 status."""
    vrf1 = await env.send(add(1, 8, SLASH8, nh_vrf1), expect=OK_ONLY)
    first = await env.send(add(0, 24, SLASH24, 1), expect=OK_ONLY)
    sender = None
    if target_offset is not None:
        target = vrf1.status_cycle + target_offset
        if target <= env.cycle:
            raise TestFailure(f"modify aimed at cycle {target}, already past in cycle {env.cycle}")
        sender = cocotb.start_soon(send_at(env, target, modify(0, 24, SLASH24, 2), OK_ONLY))
    samples = await trace_occupancy(env)
    second = None
    if sender is not None:
        second = await sender
        await env.wait_status(second.command.seq)
    retire = drop_cycle(samples, 1, after=vrf1.status_cycle)
    if retire is None:
        raise TestFailure(f"DELTA_OCC never fell to 1 after the VRF 1 status in cycle {vrf1.status_cycle}")
    return vrf1, first, second, retire


async def withdraw(dut, specifics=24, passes=2, span=8):
    env, generator = await start(dut, "withdraw")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    routes = await busy_vrf1(env, generator, specifics)
    pairs = [(0, IN_SLASH24)] * 4 + [(0, IN_SLASH24 + 0x100), (1, IN_SLASH8)]
    pairs += [(1, prefix | 0x01) for (_, _, prefix) in list(routes)[:4]]
    full_load(env, generator, pairs)
    await env.cycles(50)

    # Retirement of the /8 after its status, with the VRF 0 /24 waiting behind it
    vrf1, _, _, retire = await withdraw_round(env, 6)
    aim = (retire[0] + retire[1]) // 2 - vrf1.status_cycle
    env.log.info("withdraw: the /8 retires %d..%d cycles after its status", retire[0] - vrf1.status_cycle,
                 retire[1] - vrf1.status_cycle)

    seen = []
    nh_vrf1 = 6
    for pass_index in range(passes):
        for offset in range(-span, span + 1):
            nh_vrf1 = 11 - nh_vrf1
            vrf1, first, second, retire = await withdraw_round(env, nh_vrf1, aim + offset + pass_index)
            check_ok(env, vrf1, first, second)
            name = f"withdraw offset {offset} pass {pass_index}"
            c1, c2 = first.status_cycle, second.status_cycle
            windows.expect(name + " first", 0, IN_SLASH24, c1 + 1, c2, route(1, 24))
            windows.expect(name + " second", 0, IN_SLASH24, c2 + 1, env.cycle, route(2, 24))
            seen.append(second.transfer - retire[1])
    env.log.info("withdraw: modify arrivals relative to the /8 retirement sample %s", sorted(seen))
    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-3: two commands on one key in consecutive beats
# -----------------------------------------------------------------------------


def with_fallback(env, command):
    """A delete sent without waiting, its fallback taken from the committed routes."""
    command.fb_valid, command.fb_len, command.fb_nh = env.table.fallback(command.vrf, command.prefix, command.length)
    return command


async def back_to_back(dut, rounds=6, busy_from=4, specifics=24):
    env, generator = await start(dut, "back_to_back")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    pairs = [(0, IN_SLASH8)] * 4 + [(0, SLASH8), (0, SLASH8 | 0xFFFFFF), (0, 0x0B000000), (0, IN_SLASH24)]
    full_load(env, generator, pairs)
    await env.cycles(50)

    busy = None
    nh_vrf1 = 5
    for second_kind in ("modify", "delete"):
        for round_index in range(rounds):
            name = f"back to back {second_kind} round {round_index}"

            # Late rounds find the merge engine on a VRF 1 entry, so the first entry is still pending
            engine_busy = round_index >= busy_from
            if engine_busy:
                if busy is None:
                    busy = await busy_vrf1(env, generator, specifics)
                await wait_merged(env)
                nh_vrf1 = 11 - nh_vrf1
                await env.send(add(1, 8, SLASH8, nh_vrf1), expect=OK_ONLY)
                await env.cycles(20)

            first = await env.send(add(0, 8, SLASH8, 1), wait=False)
            if second_kind == "modify":
                command, after = modify(0, 8, SLASH8, 2), route(2, 8)
            else:
                command, after = with_fallback(env, delete(0, 8, SLASH8)), miss()
            second = await env.send(command, fallback=False, wait=False)
            await env.wait_status(second.command.seq)
            check_ok(env, first, second)
            c1, c2 = first.status_cycle, second.status_cycle
            windows.expect(name + " first", 0, IN_SLASH8, c1 + 1, c2, route(1, 8))
            cycle, entries = await occupancy(env)
            env.log.info("%s: statuses in cycles %d and %d, DELTA_OCC %d in cycle %d", name, c1, c2, entries, cycle)

            # The engine takes one entry at a time, so the second command must have overwritten the first
            if engine_busy and entries != 2:
                env.error(f"{name}: DELTA_OCC {entries} with the VRF 1 entry in merge and one VRF 0 key, expected 2")

            # Odd rounds leave the key pending for the next one, even rounds drain the buffer
            if round_index % 2:
                await env.cycles(generator.randrange(20, 120))
            else:
                await wait_merged(env)
                await env.cycles(100)
            windows.expect(name + " second", 0, IN_SLASH8, c2 + 1, env.cycle, after)

    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-4: default route added after a delete without fallback
# -----------------------------------------------------------------------------


async def default_fallback_late(dut, gaps=(10, 50, 100, 200, 400), specifics=24):
    env, generator = await start(dut, "fallback_late")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    pairs = [(0, IN_SLASH8)] * 4 + [(0, OUTSIDE), (0, SLASH8 | 0xFFFFFF), (1, IN_SLASH8)]
    full_load(env, generator, pairs)
    await env.send(add(0, 8, SLASH8, 1), expect=OK_ONLY)
    await wait_merged(env)
    await env.cycles(50)

    # The first pass merges the tombstone at once, the second keeps it pending behind a VRF 1 merge
    nh_vrf1 = 5
    for engine in ("idle", "busy"):
        if engine == "busy":
            await busy_vrf1(env, generator, specifics)
        for gap in gaps:
            name = f"late default, engine {engine}, gap {gap}"
            if engine == "busy":
                nh_vrf1 = 11 - nh_vrf1
                await env.send(add(1, 8, SLASH8, nh_vrf1), expect=OK_ONLY)
            first = await env.send(delete(0, 8, SLASH8), expect=OK_ONLY)
            if first.command.fb_valid:
                raise TestFailure(f"{name}: the delete carries a fallback, the default route is still set")
            turnaround = first.status_cycle - first.queued
            c1 = first.status_cycle
            second = await send_at(env, c1 + gap - turnaround, add(0, 0, 0, 3), OK_ONLY)
            await env.wait_status(second.command.seq)
            c2 = second.status_cycle
            _, left = await occupancy(env)
            env.log.info("%s: statuses %d cycles apart, DELTA_OCC %d after the add", name, c2 - c1, left)
            windows.expect(name + " miss", 0, IN_SLASH8, c1 + 1, c2, miss())
            await wait_merged(env)
            await env.cycles(100)
            windows.expect(name + " default", 0, IN_SLASH8, c2 + 1, env.cycle, route(3, 0))

            # Back to the /8 alone
            await env.send(delete(0, 0, 0), expect=OK_ONLY)
            await env.send(add(0, 8, SLASH8, 1), expect=OK_ONLY)
            await wait_merged(env)
            await env.cycles(generator.randrange(20, 60))

    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-5: delete with the default route as its fallback
# -----------------------------------------------------------------------------


async def default_fallback(dut, specifics=24):
    env, generator = await start(dut, "fallback")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    pairs = [(0, IN_SLASH8)] * 4 + [(0, OUTSIDE), (0, SLASH8), (1, IN_SLASH8)]
    full_load(env, generator, pairs)
    await env.send(add(0, 0, 0, 1), expect=OK_ONLY)
    await env.send(add(0, 8, SLASH8, 2), expect=OK_ONLY)

    # Deleted while the adds are pending, after they merged, and while VRF 1 keeps the merge engine busy
    busy = None
    for case in ("pending", "merged", "queued"):
        name = f"default fallback, {case}"
        if case == "merged":
            await wait_merged(env)
        if case == "queued":
            if busy is None:
                busy = await busy_vrf1(env, generator, specifics)
            await env.send(add(1, 8, SLASH8, 7), expect=OK_ONLY)
        record = await env.send(delete(0, 8, SLASH8), expect=OK_ONLY)
        command = record.command
        if (command.fb_valid, command.fb_len, command.fb_nh) != (1, 0, 1):
            raise TestFailure(f"{name}: the delete carries {command}, expected fallback /0 nh 1")
        c = record.status_cycle
        samples = await trace_occupancy(env)
        env.log.info("%s: delete status in cycle %d, DELTA_OCC %s", name, c, samples[:1] + samples[-1:])
        await env.cycles(100)
        windows.expect(name, 0, IN_SLASH8, c + 1, env.cycle, route(1, 0))
        await env.send(add(0, 8, SLASH8, 2), expect=OK_ONLY)
        await env.cycles(generator.randrange(20, 60))

    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-6: modify inside a dense level-2 chunk
# -----------------------------------------------------------------------------


async def dense_modify(dut, rounds=6):
    env, generator = await start(dut, "dense_modify")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    target = 0x0A010400
    pairs = [(0, 0x0A010001 | x << 8) for x in range(20)] + [(0, target | 1)] * 4
    full_load(env, generator, pairs)
    await load(env, {(0, 24, 0x0A010000 | (2 * k) << 8): 1 for k in range(10)})

    # The first modify lands while the adds are still pending, the others on a merged chunk
    nh = 2
    for round_index in range(rounds):
        name = f"dense modify round {round_index}"
        record = await env.send(modify(0, 24, target, nh), expect=OK_ONLY)
        c = record.status_cycle
        if round_index % 3 == 2:
            await env.cycles(generator.randrange(10, 80))
        else:
            await wait_merged(env)
            await env.cycles(100)
        windows.expect(name, 0, target | 1, c + 1, env.cycle, route(nh, 24))
        env.log.info("%s: nh %d committed in cycle %d", name, nh, c)
        nh = 5 - nh

    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-7: block reuse under a tight VRF maximum
# -----------------------------------------------------------------------------


async def reuse(dut, rounds=50, retry_limit=20):
    env, generator = await start(dut, "reuse")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    pairs = [(0, 0x0A010201)] * 3 + [(0, 0x0A010301)] * 3 + [(1, 0x0A090001)] * 2
    full_load(env, generator, pairs)
    await env.send(add(0, 24, SLASH24, 1), expect=OK_ONLY)
    await wait_merged(env)

    # VRF 0 keeps room for exactly one more /24 hold in C2 and LF2
    for pool in (C2, LF2):
        used = await env.read(reg.pool_usage(0, pool)) & 0xFFFF
        limit = used + hold_pages(24)[pool] * PAGE_WORDS[pool]
        await env.write(reg.pool_limit(0, pool), limit << 16)
        env.log.info("reuse: VRF 0 uses %d words of pool %d, maximum set to %d", used, pool, limit)

    refusals = 0
    nh = 1
    for round_index in range(rounds):
        nh = nh % 3 + 1
        if round_index % 2 == 0:
            await env.send(add(1, 24, 0x0A090000, 100 + round_index), expect=OK_ONLY, wait=False)
        else:
            await env.send(delete(1, 24, 0x0A090000), expect=OK_ONLY, wait=False)
        for _ in range(retry_limit):
            record = await env.send(modify(0, 24, SLASH24, nh), expect=(CODE_OK, CODE_QUOTA))
            if record.status.code == CODE_OK:
                break
            refusals += 1
            await env.cycles(50)
        else:
            raise TestFailure(f"reuse round {round_index}: modify refused for quota {retry_limit} times")
        await env.drain_commands()
        await trace_occupancy(env)
    env.log.info("reuse: %d rounds, %d modifies refused for quota and sent again", rounds, refusals)
    await finish(env, windows)


# -----------------------------------------------------------------------------
# MC-8: lookups around the retirement of an add
# -----------------------------------------------------------------------------


async def retire_edge(dut, rounds=6, half=15):
    env, generator = await start(dut, "retire_edge")
    accepts = Accepts(env)
    windows = Windows(env, accepts)
    pairs = [(0, IN_SLASH24)] * 16 + [(0, SLASH24), (0, SLASH24 | 0xFF), (0, SLASH24 + 0x100), (0, SLASH24 - 1)]
    full_load(env, generator, pairs)
    await env.cycles(50)

    for round_index in range(rounds):
        name = f"retire edge round {round_index}"
        await env.cycles(generator.randrange(16))
        record = await env.send(add(0, 24, SLASH24, 1), expect=OK_ONLY)
        c = record.status_cycle
        samples = await trace_occupancy(env)
        retire = drop_cycle(samples, 0, after=c)
        await env.cycles(100)
        windows.expect(name + " before", 0, IN_SLASH24, c - 50, c, miss())
        windows.expect(name + " after", 0, IN_SLASH24, c + 1, env.cycle, route(1, 24))

        # Lookups must have been accepted in most cycles around the retirement
        low, high = retire[0] - half, retire[1] + half
        covered = accepts.within(0, IN_SLASH24, low, high)
        env.log.info("%s: status %d, retired in %d..%d, %d of %d cycles around it looked up", name, c,
                     retire[0], retire[1], len(covered), high - low + 1)
        if len(covered) < (high - low + 1) * 2 // 3:
            env.error(f"{name}: only {len(covered)} of the cycles {low}..{high} had a lookup of 10.1.2.3")

        await env.send(delete(0, 24, SLASH24), expect=OK_ONLY)
        await wait_merged(env)
        await env.cycles(60)

    await finish(env, windows)
