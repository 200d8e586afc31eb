# =============================================================================
# chn_protocol_cases.py : long entry suspension counterexample tests
# =============================================================================

import random

from cocotb.triggers import RisingEdge

from chn_cases import OK_ONLY, load, wait_merged
from chn_env import Env, TestFailure, add, delete
from chn_model import registers as reg
from chn_model_cases import Accepts, Windows, check_ok, finish, full_load, modify, route

SEEDS = {
    "split_step": 0x5EED0B01,
    "stale_group": 0x5EED0B02,
    "second_long": 0x5EED0B03,
    "early_step": 0x5EED0B04,
    "open_round": 0x5EED0B05,
    "retire_round": 0x5EED0B06,
}

LF1 = 0

GROUP_SHIFT     = 22
SLASH5          = 0x08000000
SLASH7          = 0x08000000
SLASH2          = 0x00000000
SECOND_SLASH5   = 0x28000000
VRF1_SLASH6     = 0x08000000
CHUNK_POSITIONS = (1, 33)
NEW_POSITION    = 50
LEVEL1_POSITION = 10
LEAF_POSITION   = 20
SLASH24_INDEX   = 5
UPDATE_LIMIT    = 16000
LONG_WAIT       = 400000
POLL            = 40


def group_base(prefix, index):
    return prefix | index << GROUP_SHIFT


def slash16(prefix, index, position):
    return group_base(prefix, index) | position << 16


def chunk_route(prefix, index, position):
    return slash16(prefix, index, position) | SLASH24_INDEX << 8


def group_addresses(prefix, index):
    """Inside a /24, under its chunk's cover, in a plain leaf, in the new chunk and in the level-1 route."""
    return [
        chunk_route(prefix, index, CHUNK_POSITIONS[0]) | 1,
        chunk_route(prefix, index, CHUNK_POSITIONS[1]) | 1,
        slash16(prefix, index, CHUNK_POSITIONS[0]) | (SLASH24_INDEX + 1) << 8 | 1,
        slash16(prefix, index, LEAF_POSITION) | 1,
        chunk_route(prefix, index, NEW_POSITION) | 1,
        slash16(prefix, index, LEVEL1_POSITION) | 1,
    ]


async def start(dut, name):
    env = Env(dut, SEEDS[name])
    await env.start()
    accepts = Accepts(env)
    return env, random.Random(SEEDS[name] + 1), Windows(env, accepts)


async def long_over_chunks(env, vrf, prefix, length, groups, nh=1):
    """The long route and one /24 below each of two /16 positions of every listed group."""
    routes = {(vrf, 24, chunk_route(prefix, index, position)): 100 + index
              for index in groups for position in CHUNK_POSITIONS}
    await load(env, routes)
    await env.send(add(vrf, length, prefix, nh), expect=OK_ONLY)
    await wait_merged(env, limit=LONG_WAIT)


def lookups_over(env, generator, vrf, prefix, groups, extra=()):
    pairs = [(vrf, address) for index in groups for address in group_addresses(prefix, index)]
    full_load(env, generator, pairs + list(extra))


def present(env, vrf, length, prefix):
    return env.table.route(vrf, length, prefix) is not None


async def toggle(env, vrf, length, prefix, nh):
    """Delete the route if it is set, else add it; the delete takes its fallback from the model."""
    if present(env, vrf, length, prefix):
        command = delete(vrf, length, prefix)
    else:
        command = add(vrf, length, prefix, nh)
    record = await env.send(command, expect=OK_ONLY)
    check_ok(env, record)
    return record


async def long_held(env, vrf=0):
    """A pending long add or modify is the only LF1 charge of its VRF in these tests."""
    return (await env.read(reg.pool_usage(vrf, LF1))) >> 16 != 0


async def occupancy(env):
    return await env.read(reg.DELTA_OCC) & 0x1FF


async def long_alone(env, vrf, length, prefix, nh):
    """Cycles from the commit of a long modify to its retirement with nothing else pending."""
    record = await env.send(modify(vrf, length, prefix, nh), expect=OK_ONLY)
    check_ok(env, record)
    if not await long_held(env, vrf):
        raise TestFailure(f"{record.command}: no LF1 charge seen after its commit")
    await wait_merged(env, limit=LONG_WAIT)
    took = env.cycle - record.status_cycle
    env.log.info("%s merged alone in %d cycles", record.command, took)
    if await long_held(env, vrf):
        raise TestFailure(f"{record.command}: LF1 charge of VRF {vrf} still set after DELTA_OCC read 0")
    return took


async def wait_until(env, cycle):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)


# -----------------------------------------------------------------------------
# PC-1: no take inside a step
# -----------------------------------------------------------------------------


async def split_step(dut, rounds=2):
    env, generator, windows = await start(dut, "split_step")
    groups = (0, 1, 2, 15, 16, 29, 30, 31)
    await long_over_chunks(env, 0, SLASH5, 5, groups)
    lookups_over(env, generator, 0, SLASH5, groups, extra=[(0, 0x07FF0001), (0, 0x10000001)])
    await env.cycles(50)

    # Each delete removes a chunk whose cover is the long route, at a spread of points in the merge
    nh = 1
    for round_index in range(rounds):
        nh = 3 - nh
        record = await env.send(modify(0, 5, SLASH5, nh), expect=OK_ONLY)
        c = record.status_cycle
        order = groups if round_index % 2 == 0 else tuple(reversed(groups))
        for index in order:
            await toggle(env, 0, 24, chunk_route(SLASH5, index, CHUNK_POSITIONS[0]), 100 + index)
            await env.cycles(generator.randrange(60, 400))
        await wait_merged(env, limit=LONG_WAIT)
        await env.cycles(100)
        windows.expect(f"split step round {round_index}", 0, group_addresses(SLASH5, groups[3])[3],
                       c + 1, env.cycle, route(nh, 5))
        env.log.info("split step round %d: long modify committed in cycle %d, drained in cycle %d",
                     round_index, c, env.cycle)

        # Chunks back in place for the next round, with the merge engine idle
        for index in groups:
            if not present(env, 0, 24, chunk_route(SLASH5, index, CHUNK_POSITIONS[0])):
                await toggle(env, 0, 24, chunk_route(SLASH5, index, CHUNK_POSITIONS[0]), 100 + index)
        await wait_merged(env, limit=LONG_WAIT)

    await finish(env, windows)


# -----------------------------------------------------------------------------
# PC-2: chunks made and removed in groups the long entry has not reached
# -----------------------------------------------------------------------------


async def stale_group(dut, rounds=4):
    env, generator, windows = await start(dut, "stale_group")
    groups = (0, 1, 16, 30, 31)
    await long_over_chunks(env, 0, SLASH5, 5, groups)
    lookups_over(env, generator, 0, SLASH5, groups)
    await env.cycles(50)

    # Both ends of the range, so that one end is ahead of the merge whichever way it walks
    nh = 1
    for round_index in range(rounds):
        nh = 3 - nh
        record = await env.send(modify(0, 5, SLASH5, nh), expect=OK_ONLY)
        c = record.status_cycle
        await env.cycles(generator.randrange(20, 200))
        ends = (31, 0, 30, 1) if round_index % 2 == 0 else (0, 31, 1, 30)
        for index in ends:
            await toggle(env, 0, 24, chunk_route(SLASH5, index, NEW_POSITION), 200 + index)
            await toggle(env, 0, 24, chunk_route(SLASH5, index, CHUNK_POSITIONS[1]), 100 + index)
            await toggle(env, 0, 16, slash16(SLASH5, index, LEVEL1_POSITION), 300 + index)
        busy = await occupancy(env)
        env.log.info("stale group round %d: 12 short commands done %d cycles after the long commit, DELTA_OCC %d",
                     round_index, env.cycle - c, busy)
        await wait_merged(env, limit=LONG_WAIT)
        await env.cycles(100)
        windows.expect(f"stale group round {round_index}", 0, group_addresses(SLASH5, 16)[3], c + 1, env.cycle,
                       route(nh, 5))

    await finish(env, windows)


# -----------------------------------------------------------------------------
# PC-3: second long entry while one is held
# -----------------------------------------------------------------------------


async def second_long(dut, rounds=2):
    env, generator, windows = await start(dut, "second_long")
    groups = (0, 1, 16, 31)
    await long_over_chunks(env, 0, SLASH5, 5, groups)
    await env.send(add(0, 5, SECOND_SLASH5, 7), expect=OK_ONLY)
    await env.send(add(1, 6, VRF1_SLASH6, 8), expect=OK_ONLY)
    await wait_merged(env, limit=LONG_WAIT)
    second = [(0, group_base(SECOND_SLASH5, index) | 0x10001) for index in (0, 15, 31)]
    vrf1 = [(1, group_base(VRF1_SLASH6, index) | 0x10001) for index in (0, 15)]
    lookups_over(env, generator, 0, SLASH5, groups, extra=second + vrf1)
    await env.cycles(50)

    # Two more long entries and short ones committed while the first long entry is merged
    nh = 1
    for round_index in range(rounds):
        nh = 3 - nh
        first = await env.send(modify(0, 5, SLASH5, nh), expect=OK_ONLY)
        await env.cycles(generator.randrange(300, 1500))
        others = [await env.send(modify(0, 5, SECOND_SLASH5, 7 + nh), expect=OK_ONLY),
                  await env.send(modify(1, 6, VRF1_SLASH6, 8 + nh), expect=OK_ONLY)]
        for index in (31, 0):
            await toggle(env, 0, 24, chunk_route(SLASH5, index, NEW_POSITION), 200 + index)
        check_ok(env, first, *others)
        await wait_merged(env, limit=LONG_WAIT)
        await env.cycles(100)
        name = f"second long round {round_index}"
        windows.expect(name, 0, group_addresses(SLASH5, 16)[3], first.status_cycle + 1, env.cycle, route(nh, 5))
        windows.expect(name + " second", 0, second[1][1], others[0].status_cycle + 1, env.cycle, route(7 + nh, 5))
        windows.expect(name + " vrf 1", 1, vrf1[1][1], others[1].status_cycle + 1, env.cycle, route(8 + nh, 6))

    await finish(env, windows)


# -----------------------------------------------------------------------------
# PC-4: a short entry waits for at most one long step
# -----------------------------------------------------------------------------


async def short_retire(env, record, limit=UPDATE_LIMIT * 2):
    """Cycle at which DELTA_OCC shows the short entry gone with the VRF 0 long entry still held."""
    begin = record.status_cycle
    while env.cycle - begin < limit:
        entries = await occupancy(env)
        cycle = env.cycle
        held = await long_held(env)
        if entries == 0 or (entries <= 1 and not held):
            raise TestFailure(f"{record.command}: the long entry retired first, the test did not show the wait")
        if entries == 1:
            return cycle
        await env.cycles(POLL)
    raise TestFailure(f"{record.command}: still pending {limit} cycles after its commit")


async def early_step(dut, spacing=6000):
    env, generator, windows = await start(dut, "early_step")
    groups = (0, 1, 128, 254, 255)
    await long_over_chunks(env, 0, SLASH2, 2, groups)
    shorts = [0x0A090100, 0x0A090200, 0x0A090300]
    lookups_over(env, generator, 0, SLASH2, groups, extra=[(1, prefix | 1) for prefix in shorts])
    await env.cycles(50)
    alone = await long_alone(env, 0, 2, SLASH2, 2)

    # Short entries of VRF 1 spaced through the long merge, each checked against the update bound
    record = await env.send(modify(0, 2, SLASH2, 1), expect=OK_ONLY)
    c = record.status_cycle
    sent = 0
    for index, prefix in enumerate(shorts):
        at = c + 4000 + index * spacing
        if at + UPDATE_LIMIT > c + alone:
            break
        await wait_until(env, at)
        short = await env.send(add(1, 24, prefix, 40 + index), expect=OK_ONLY)
        retired = await short_retire(env, short)
        waited = retired - short.status_cycle
        env.log.info("early step: %s committed %d cycles into the long merge, retired %d cycles later",
                     short.command, short.status_cycle - c, waited)
        if waited > UPDATE_LIMIT:
            env.error(f"{short.command} retired {waited} cycles after its commit, over {UPDATE_LIMIT}")
        sent += 1
    if sent == 0:
        raise TestFailure(f"the long merge took {alone} cycles, too short for a short entry inside it")
    await wait_merged(env, limit=LONG_WAIT)
    await env.cycles(100)
    windows.expect("early step", 0, group_addresses(SLASH2, 128)[3], c + 1, env.cycle, route(1, 2))
    await finish(env, windows)


# -----------------------------------------------------------------------------
# PC-5: the long entry steps after every round
# -----------------------------------------------------------------------------


async def open_round(dut, depth=2):
    env, generator, windows = await start(dut, "open_round")
    groups = (0, 1, 6, 7)
    steps = 1 << (10 - 7)
    await long_over_chunks(env, 0, SLASH7, 7, groups)
    stream = [0x0A090000 | index << 8 for index in range(8)]
    lookups_over(env, generator, 0, SLASH7, groups, extra=[(1, prefix | 1) for prefix in stream])
    await env.cycles(50)
    alone = await long_alone(env, 0, 7, SLASH7, 2)
    short = 0
    for _ in range(2):
        record = await toggle(env, 1, 24, stream[0], 50)
        await wait_merged(env)
        short = max(short, env.cycle - record.status_cycle)

    # Each round holds at most depth short entries and the one in flight, then the long entry steps
    bound = alone + steps * (depth + 1) * short
    record = await env.send(modify(0, 7, SLASH7, 1), expect=OK_ONLY)
    c = record.status_cycle
    end = c + 2 * bound
    retired = None
    sent = 0
    while env.cycle < end and retired is None:
        if await occupancy(env) <= depth:
            await toggle(env, 1, 24, stream[sent % len(stream)], 50 + sent % 7)
            sent += 1
        if not await long_held(env):
            retired = env.cycle
    env.log.info("open round: %d short commands, long merge alone %d cycles, short merge %d cycles, bound %d, "
                 "with the short commands %s", sent, alone, short, bound,
                 "not done" if retired is None else f"{retired - c} cycles")
    if retired is None:
        while await long_held(env):
            await env.cycles(POLL)
        env.error(f"the long modify was still held {end - c} cycles after its commit with short entries always "
                  f"pending ({sent} sent), over twice the bound of {bound}, and retired {env.cycle - end} cycles "
                  f"after the short commands stopped")
    elif retired - c > bound:
        env.error(f"the long modify retired {retired - c} cycles after its commit, over the bound of {bound}")
    await wait_merged(env, limit=LONG_WAIT)
    await env.cycles(100)
    windows.expect("open round", 0, group_addresses(SLASH7, 6)[3], c + 1, env.cycle, route(1, 7))
    await finish(env, windows)


# -----------------------------------------------------------------------------
# PC-6: shadowed long entry, its successor and short entries around its end
# -----------------------------------------------------------------------------


async def retire_round(dut, rounds=3, period=800):
    env, generator, windows = await start(dut, "retire_round")
    groups = (0, 1, 16, 30, 31)
    await long_over_chunks(env, 0, SLASH5, 5, groups)
    stream = [0x0A090000 | index << 8 for index in range(4)]
    lookups_over(env, generator, 0, SLASH5, groups, extra=[(1, prefix | 1) for prefix in stream])
    await env.cycles(50)

    # A modify of the long key while it is merged, and short deletes whose fallback is the long route
    nh = 1
    for round_index in range(rounds):
        name = f"retire round {round_index}"
        first = await env.send(modify(0, 5, SLASH5, nh + 1), expect=OK_ONLY)
        await env.cycles(generator.randrange(500, 3000))
        second = await env.send(modify(0, 5, SLASH5, nh + 2), expect=OK_ONLY)
        for index in (31, 0):
            await toggle(env, 0, 24, chunk_route(SLASH5, index, CHUNK_POSITIONS[0]), 100 + index)
        sent = 0
        while await occupancy(env) > 0:
            if sent * period > LONG_WAIT:
                raise TestFailure(f"{name}: DELTA_OCC not 0 after {sent} short commands")
            await toggle(env, 1, 24, stream[sent % len(stream)], 60 + sent % 5)
            sent += 1
            await env.cycles(period)
        check_ok(env, first, second)
        c1, c2 = first.status_cycle, second.status_cycle
        address = group_addresses(SLASH5, 16)[3]
        windows.expect(name + " first", 0, address, c1 + 1, c2, route(nh + 1, 5))
        await env.cycles(100)
        windows.expect(name + " second", 0, address, c2 + 1, env.cycle, route(nh + 2, 5))
        env.log.info("%s: long modifies committed in cycles %d and %d, %d short commands until drained",
                     name, c1, c2, sent)
        nh = 3 - nh

    await finish(env, windows)
