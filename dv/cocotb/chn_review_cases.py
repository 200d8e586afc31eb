# =============================================================================
# chn_review_cases.py : test bodies for the design review cases
# =============================================================================

import copy
import itertools
import random

from chn_cases import OK_ONLY, address_source, all_ports, check_counter_values, load, route_addresses, wait_merged
from chn_env import Env, TestFailure, add, delete, make_command
from chn_model_cases import StatusGate
from chn_model import CODE_FULL, CODE_MALFORMED, CODE_OK, CODE_QUOTA, OP_ADD, OP_MODIFY, DeltaEntries, hold_pages
from chn_model import registers as reg
from chn_model.commands import NUM_POOLS, PAGE_WORDS

SEEDS = {
    "short_route_quota": 0x5EED0901,
    "rpf_table_init": 0x5EED0902,
    "short_prefix_latency": 0x5EED0903,
    "fallback_after_refusal": 0x5EED0904,
    "delete_shadow": 0x5EED0905,
    "pool_limit_full": 0x5EED0906,
    "vrf_enable_under_load": 0x5EED0907,
    "delta_last_entry": 0x5EED0908,
    "delta_occ_decision": 0x5EED0909,
}

LF1, C2, LF2, C3, LF3 = range(NUM_POOLS)

REFUSED      = (CODE_QUOTA, CODE_FULL)
OK_OR_FULL   = (CODE_OK, CODE_FULL)
UPDATE_LIMIT = 16000


async def start(dut, name, **options):
    env = Env(dut, SEEDS[name])
    await env.start(**options)
    return env, random.Random(SEEDS[name] + 1)


async def usage(env, vrf, pool):
    """POOL_USAGE of one VRF as (words in use, words charged)."""
    value = await env.read(reg.pool_usage(vrf, pool))
    return value & 0xFFFF, value >> 16


async def pool_words(env, vrf):
    """Words in use by the VRF and free words, over every pool."""
    used = [(await usage(env, vrf, pool))[0] for pool in range(NUM_POOLS)]
    free = [await env.read(reg.pool_free(pool)) & 0x1FFFF for pool in range(NUM_POOLS)]
    return used, free


async def load_paced(env, routes, batch=16, expect=OK_ONLY):
    """Load in batches that merge before the next, so that pending charges stay small."""
    items = list(routes.items())
    records = []
    for first in range(0, len(items), batch):
        records += await load(env, dict(items[first:first + batch]), expect=expect)
        await wait_merged(env, limit=200000)
    return records


async def restore_limits(env, vrfs=(0, 1)):
    for vrf in vrfs:
        for pool in range(NUM_POOLS):
            address = reg.pool_limit(vrf, pool)
            await env.write(address, env.map[address].reset)


def passes(env):
    return sum(state.results - state.rpf_fails for state in env.port)


def results(env):
    return sum(state.results for state in env.port)


async def check_no_charges(env, settle=500):
    """Once every entry has retired no VRF holds a charge."""
    await env.cycles(settle)
    for pool in range(NUM_POOLS):
        charged = await env.read(reg.pool_charged(pool)) & 0x1FFFF
        if charged:
            env.error(f"POOL_CHARGED[{pool}] is {charged} with the delta buffer empty")
        for vrf in range(env.num_vrf):
            words = (await usage(env, vrf, pool))[1]
            if words:
                env.error(f"POOL_USAGE[{vrf}][{pool}] charges {words} words with the delta buffer empty")


# -----------------------------------------------------------------------------
# Quota of a short route
# -----------------------------------------------------------------------------


async def short_route_quota(dut):
    env, generator = await start(dut, "short_route_quota")
    base = {(0, 8, 0x0A000000): 501, (0, 16, 0x40010000): 502, (0, 24, 0x0A010200): 503, (1, 8, 0x0A000000): 504}
    await load(env, base)
    await wait_merged(env)
    probes = [(0, 1, 0x00000000), (0, 1, 0x80000000), (0, 9, 0x40000000)] + list(base)
    addresses = route_addresses(generator, probes, per_route=4)
    all_ports(env, address_source(env, generator, addresses, vrfs=(0, 1)))
    await env.cycles(100)

    limit = 100
    await env.write(reg.pool_limit(0, LF1), limit << 16)
    before = await usage(env, 0, LF1)
    charged_before = await env.read(reg.pool_charged(LF1))
    env.log.info("VRF 0 LF1 before the /1 adds: %d used, %d charged, maximum %d", *before, limit)
    if before[1]:
        env.error(f"VRF 0 holds {before[1]} LF1 charge words with the delta buffer empty")

    for opcode in (OP_ADD, OP_MODIFY):
        for prefix in (0x00000000, 0x80000000):
            await env.send(make_command(opcode, 0, 1, prefix, 510), expect=(CODE_QUOTA,))
    after = await usage(env, 0, LF1)
    charged_after = await env.read(reg.pool_charged(LF1))
    occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
    if after != before or charged_after != charged_before:
        env.error(
            f"refused /1 adds changed VRF 0 LF1 from {before} to {after}, "
            f"POOL_CHARGED from {charged_before} to {charged_after}"
        )
    if occupancy:
        env.error(f"DELTA_OCC reads {occupancy} after commands that were all refused")

    record = await env.send(add(0, 9, 0x40000000, 511), expect=OK_ONLY)
    charged = (await usage(env, 0, LF1))[1]
    env.log.info("/9 committed in cycle %d, VRF 0 LF1 charge %d words after it", record.status_cycle, charged)
    held = hold_pages(9)[LF1] * PAGE_WORDS[LF1]
    if charged > held:
        env.error(f"VRF 0 is charged {charged} LF1 words with one /9 pending, its hold is {held}")
    await wait_merged(env)
    await env.cycles(200)

    # Maximum exactly at usage plus the /1 hold of 32 pages, and one word below
    used = (await usage(env, 0, LF1))[0]
    await env.write(reg.pool_limit(0, LF1), (used + 511) << 16)
    await env.send(add(0, 1, 0x80000000, 512), expect=(CODE_QUOTA,))
    await env.write(reg.pool_limit(0, LF1), (used + 512) << 16)
    record = await env.send(add(0, 1, 0x80000000, 513), expect=OK_OR_FULL)
    env.log.info("/1 with the maximum at usage %d plus 512 answered %s", used, record.status.name)
    await env.cycles(300)
    if record.status.code == CODE_OK:
        await env.send(delete(0, 1, 0x80000000), expect=OK_ONLY)
    await env.send(delete(0, 9, 0x40000000), expect=OK_ONLY)
    await env.cycles(300)
    await env.drain_lookups()
    merged = await wait_merged(env, limit=300000)
    env.log.info("the /1 add and the deletes retired %d cycles after the lookups stopped", merged)
    await restore_limits(env, vrfs=(0,))
    await check_no_charges(env)
    await check_counter_values(env)
    env.check()


# -----------------------------------------------------------------------------
# Next-hop-to-port table after reset
# -----------------------------------------------------------------------------


async def rpf_table_init(dut, cycles=1600):
    env, generator = await start(dut, "rpf_table_init")
    routes = {(0, 16, 0x0A090000): 520, (0, 24, 0x0A090300): 521, (0, 8, 0x0B000000): 522, (0, 0, 0): 523}
    sources = route_addresses(generator, [key for key in routes if key[1]])
    sources = [address for address in sources if (address >> 24) in (0x0A, 0x0B)]
    destinations = route_addresses(generator, list(routes))

    sweep = itertools.count()

    def source():
        # Port 0 is what an invalid entry would hold if only the port were compared
        in_port = 0 if generator.random() < 0.5 else next(sweep) % 256
        return (0, generator.choice(destinations), generator.choice(sources), in_port)

    await env.write(reg.RPF_STRICT, 0x1)
    await load(env, routes)
    all_ports(env, source)
    await env.cycles(cycles)
    await env.drain_lookups()
    seen = passes(env)
    env.log.info("unwritten table: %d results, %d passes", results(env), seen)
    if seen:
        env.error(f"{seen} strict RPF passes with no next-hop-to-port entry written since reset")

    entries = {520: 0, 521: 5, 522: 200}
    for nh, port in entries.items():
        await env.write(reg.NH_PORT_ADDR, nh)
        await env.write(reg.NH_PORT_DATA, 0x100 | port)
    first = passes(env)
    all_ports(env, source)
    await env.cycles(cycles)
    await env.drain_lookups()
    env.log.info("written table: %d passes", passes(env) - first)
    if passes(env) == first:
        env.error("no strict RPF pass after the next-hop-to-port entries were written")
    await check_counter_values(env)

    # Reset while lookups flow, then the same routes without table writes
    all_ports(env, source)
    await env.cycles(generator.randrange(50, 150))
    await env.reset(cycles=3)
    await env.write(reg.RPF_STRICT, 0x1)
    await env.drain_lookups()
    await load(env, routes)
    first = passes(env)
    all_ports(env, source)
    await env.cycles(cycles)
    await env.drain_lookups()
    seen = passes(env) - first
    env.log.info("after reset: %d passes", seen)
    if seen:
        env.error(f"{seen} strict RPF passes after reset with entries written only before it")
    for nh in entries:
        await env.write(reg.NH_PORT_ADDR, nh)
        value = await env.read(reg.NH_PORT_DATA)
        if (value >> 8) & 1:
            env.error(f"NH_PORT_DATA[{nh}] reads 0x{value:x} after reset, expected an invalid entry")
    env.check()


# -----------------------------------------------------------------------------
# Update latency behind a short-prefix merge
# -----------------------------------------------------------------------------


async def short_prefix_latency(dut, most=1024, batch=16, budget=600000):
    env, generator = await start(dut, "short_prefix_latency")

    # Room kept for the /4 and for VRF 1
    for pool, room in ((LF1, 128), (C2, 32), (LF2, 256)):
        await env.write(reg.pool_limit(0, pool), (env.map.pool_words[pool] - room) << 16)
    blocks = generator.sample(range(0x1000, 0x2000), most)
    placed = []
    begin = env.cycle
    for first in range(0, most, batch):
        routes = {(0, 24, block << 16 | generator.randrange(256) << 8): 600 + len(placed) + index
                  for index, block in enumerate(blocks[first:first + batch])}
        records = await load(env, routes, expect=(CODE_OK,) + REFUSED)
        placed += [record.command.key for record in records if record.status.code == CODE_OK]
        await wait_merged(env, limit=200000)
        refused = sum(1 for record in records if record.status.code != CODE_OK)
        if refused == len(records) or env.cycle - begin > budget:
            break
    used, free = await pool_words(env, 0)
    env.log.info(
        "%d /24 chunks under 16.0.0.0/4 in %d cycles, VRF 0 uses %s, free %s",
        len(placed),
        env.cycle - begin,
        used,
        free,
    )
    if len(placed) < 64:
        env.error(f"only {len(placed)} /24 chunks placed under 16.0.0.0/4")
    await restore_limits(env, vrfs=(0,))

    slash24 = (1, 24, 0xC0A80700)
    chunk_addresses = [prefix | generator.randrange(256) for (_, _, prefix) in placed]

    def source():
        draw = generator.random()
        if draw < 0.4:
            return (0, generator.choice(chunk_addresses))
        if draw < 0.75:
            return (0, 0x10000000 | generator.getrandbits(28))
        return (1, (slash24[2] + generator.randrange(512) - 128) & 0xFFFFFFFF)

    all_ports(env, source)
    await env.cycles(300)

    cover = await env.send(add(0, 4, 0x10000000, 700), expect=OK_ONLY)
    record = await env.send(add(*slash24, 701), expect=OK_ONLY)
    commit = record.status_cycle
    retired = {}
    while len(retired) < 2:
        if 1 not in retired and (await usage(env, 1, LF2))[1] == 0:
            retired[1] = env.cycle
        if 0 not in retired and (await usage(env, 0, LF1))[1] == 0:
            retired[0] = env.cycle
        if env.cycle - commit > 4 * UPDATE_LIMIT:
            break
        await env.cycles(8)
    slash4_cycles = retired.get(0, env.cycle) - cover.status_cycle
    slash24_cycles = retired.get(1, env.cycle) - commit
    env.log.info(
        "with %d chunks below: /4 retired %s%d cycles after its commit, VRF 1 /24 %s%d cycles after its commit "
        "(target %d)",
        len(placed),
        "" if 0 in retired else "over ",
        slash4_cycles,
        "" if 1 in retired else "over ",
        slash24_cycles,
        UPDATE_LIMIT,
    )
    if slash24_cycles > UPDATE_LIMIT:
        env.error(
            f"VRF 1 /24 committed in cycle {commit} behind a /4 over {len(placed)} chunks "
            f"still charged {slash24_cycles} cycles later, over {UPDATE_LIMIT}"
        )
    await wait_merged(env, limit=200000)
    await env.cycles(300)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# Fallback of a delete after a refused covering command
# -----------------------------------------------------------------------------


async def fallback_after_refusal(dut, hold=300):
    env, generator = await start(dut, "fallback_after_refusal")
    base = {
        (0, 8, 0x0A000000): 540,
        (0, 16, 0x0A010000): 541,
        (0, 24, 0x0A010200): 542,
        (0, 24, 0x0A010300): 543,
        (0, 25, 0x0A010280): 544,
    }
    extras = [(0, 20, 0x0A010000), (0, 23, 0x0A010200)]
    addresses = route_addresses(generator, list(base) + extras, per_route=6)
    covering = [
        make_command(OP_MODIFY, 0, 16, 0x0A010000, 550),
        delete(0, 16, 0x0A010000),
        add(0, 20, 0x0A010000, 551),
        add(0, 23, 0x0A010200, 552),
        make_command(OP_MODIFY, 0, 8, 0x0A000000, 553),
        add(0, 0, 0, 554),
    ]
    refusals = 0
    for index, command in enumerate(covering):
        await load(env, base)
        await wait_merged(env)
        all_ports(env, address_source(env, generator, addresses))
        await env.cycles(100)

        # A delete pending under the covering command
        await env.send(delete(0, 24, 0x0A010300), expect=OK_ONLY)

        env.sts.pause = True
        for filler in range(5):
            await env.send(add(0, 24, 0x0A460000 | index << 12 | filler << 8, 560 + filler), expect=OK_ONLY, wait=False)
        covering_record = await env.send(command, expect=OK_OR_FULL, wait=False)
        await env.cycles(hold)
        env.sts.pause = False
        status = await env.wait_status(command.seq)
        env.log.info("%s with the VRF queue full: %s", command, status.name)
        if status.code == CODE_FULL:
            refusals += 1

        # The CPU waits for the covering status, so these fallbacks come from the committed routes
        await env.send(delete(0, 24, 0x0A010200), expect=OK_ONLY)
        await env.send(delete(0, 25, 0x0A010280), expect=OK_ONLY)
        await env.cycles(generator.randrange(20, 200))
        await wait_merged(env)
        await env.cycles(200)
        await env.drain_lookups()
        for key in extras + [(0, 0, 0)]:
            if env.table.route(*key) is not None:
                await env.send(delete(*key), expect=OK_ONLY)
        if covering_record.status.code == CODE_OK:
            env.log.info("round %d: the covering command was not refused", index)
    if not refusals:
        env.error("no covering command was refused full, so the case was not reached")
    await wait_merged(env)
    await env.drain_lookups()
    await check_counter_values(env)
    env.check()


# -----------------------------------------------------------------------------
# Delete of a route whose add is being merged
# -----------------------------------------------------------------------------


async def delete_shadow(dut, delays=(0, 8, 40, 150, 600, 0)):
    env, generator = await start(dut, "delete_shadow")
    base = 0x0A500000
    blocks = generator.sample(range(256), 96)
    specifics = {(0, 24, base | block << 8): 800 + index for index, block in enumerate(blocks)}
    specifics.update({(0, 28, base | block << 8 | 0x60): 900 + index for index, block in enumerate(blocks[:24])})
    specifics[(0, 8, 0x0A000000)] = 799
    await load_paced(env, specifics)
    addresses = route_addresses(generator, list(specifics) + [(0, 16, base)], per_route=2)
    addresses += [base | generator.getrandbits(16) for _ in range(200)]
    all_ports(env, address_source(env, generator, addresses))
    await env.cycles(200)

    shadowed = 0
    for delay in delays:
        # Maximum of every pool at usage plus the hold of the /16
        used = [(await usage(env, 0, pool))[0] for pool in range(NUM_POOLS)]
        for pool, pages in enumerate(hold_pages(16)):
            await env.write(reg.pool_limit(0, pool), (used[pool] + pages * PAGE_WORDS[pool]) << 16)
        record = await env.send(add(0, 16, base, 850), expect=OK_ONLY)
        await env.cycles(delay)
        removal = await env.send(delete(0, 16, base), expect=OK_ONLY)
        occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
        if occupancy >= 2:
            shadowed += 1
        env.log.info(
            "/16 add committed in %d, delete in %d, DELTA_OCC %d after it",
            record.status_cycle,
            removal.status_cycle,
            occupancy,
        )
        await wait_merged(env, limit=100000)
        await env.cycles(1500)
        await restore_limits(env, vrfs=(0,))
    if not shadowed:
        env.error("no delete found the /16 add still in the delta buffer, so the shadow case was not reached")
    await env.drain_lookups()
    await check_no_charges(env)
    env.check()


# -----------------------------------------------------------------------------
# Pool filled to its limit, then drained
# -----------------------------------------------------------------------------


def slash16_keys(vrf, count, first=0x2000):
    """Every other /16 from the first, so that no two join into one interval."""
    return [(vrf, 16, (first + 2 * index) << 16) for index in range(count)]


async def fill(env, keys, nh, codes=(CODE_OK, CODE_FULL)):
    """Adds in batches sized to the free LF1 pages, one at a time near the end, until four are refused."""
    placed = []
    refused = []
    index = 0
    while index < len(keys) and len(refused) < 4:
        free = await env.read(reg.pool_free(LF1)) & 0x1FFFF
        pages = free // PAGE_WORDS[LF1]
        batch = max(1, min(64, (pages - 8) // (2 * hold_pages(16)[LF1])))
        routes = {key: nh + index + position for position, key in enumerate(keys[index:index + batch])}
        records = await load(env, routes, expect=codes, retry=CODE_FULL not in codes)
        index += len(routes)
        placed += [record.command.key for record in records if record.status.code == CODE_OK]
        for record in records:
            if record.status.code != CODE_OK:
                refused.append(record.command.key)
                env.log.info("%s refused %s, LF1 had %d words free", record.command, record.status.name, free)
        await wait_merged(env, limit=200000)
    return placed, refused


async def snapshot(env):
    """VRF 0 usage and the free words not used by VRF 1, over every pool."""
    used, free = await pool_words(env, 0)
    other = [(await usage(env, 1, pool))[0] for pool in range(NUM_POOLS)]
    return used, [words + taken for words, taken in zip(free, other)]


async def drain(env, name, placed, before, batch=32):
    # Deletes are paced too, because one that finds no free delta entry is refused full
    for first in range(0, len(placed), batch):
        for key in placed[first:first + batch]:
            while len(env.outstanding) >= 4:
                await env.cycles(1)
            await env.send(delete(*key), expect=OK_ONLY, wait=False)
        await env.drain_commands()
        await wait_merged(env, limit=200000)
    await env.cycles(500)
    after = await snapshot(env)
    env.log.info("%s: %d deletes retired, VRF 0 uses %s (before %s)", name, len(placed), after[0], before[0])
    if after[0] != before[0]:
        env.error(f"{name}: VRF 0 uses {after[0]} words after deleting every added route, {before[0]} before")
    if after[1] != before[1]:
        env.error(f"{name}: free words beside VRF 1 are {after[1]} after the deletes, {before[1]} before")

    # Usage of every VRF and the free words make up the pool, less the shared first page of LF1
    for pool, size in enumerate(env.map.pool_words):
        words = after[1][pool] + after[0][pool] + (16 if pool == LF1 else 0)
        if words != size:
            env.error(f"{name}: pool {pool} adds up to {words} words once retired, its size is {size}")


async def pool_limit_full(dut, most=2400):
    env, generator = await start(dut, "pool_limit_full")
    other = 0x0A650000
    await load(env, {(1, 24, other | 0x100): 990, (1, 16, other): 991, (0, 8, 0x20000000): 992})
    await wait_merged(env)
    keys = slash16_keys(0, most)
    lookups = route_addresses(generator, keys[:64], per_route=1)

    def source():
        if generator.random() < 0.8:
            if generator.random() < 0.5:
                return (0, generator.choice(lookups))
            return (0, 0x20000000 | generator.getrandbits(27))
        return (1, other | generator.getrandbits(16))

    lf1_words = env.map.pool_words[LF1]

    # Without a minimum: LF1 filled through VRF 0 until the pool refuses it
    await env.write(reg.pool_limit(0, LF1), 0xFFFF << 16)
    before = await snapshot(env)
    all_ports(env, source, valid_rate=0.1)
    placed, refused = await fill(env, keys, nh=1000)
    used, free = await pool_words(env, 0)
    env.log.info("pool full: %d /16s placed, %d refused, VRF 0 uses %s, free %s", len(placed), len(refused), used, free)
    if not refused:
        env.error(f"{len(placed)} /16 adds placed without LF1 refusing one")
    elif free[LF1] > lf1_words // 2:
        env.error(f"LF1 refused full with {free[LF1]} of {lf1_words} words free")
    all_ports(env, source, valid_rate=0.6)
    await env.cycles(300)

    # With no minimum set, the pool check is the same for both VRFs and for a /16 and a /24
    free_lf1 = await env.read(reg.pool_free(LF1)) & 0x1FFFF
    last = await env.send(add(*keys[len(placed) + len(refused)], 995), expect=OK_OR_FULL)
    codes = (CODE_FULL,) if last.status.code == CODE_FULL else OK_OR_FULL
    record = await env.send(add(1, 24, other | 0x200, 993), expect=codes)
    env.log.info(
        "%d LF1 words free: VRF 0 /16 add %s, then VRF 1 /24 add %s",
        free_lf1,
        last.status.name,
        record.status.name,
    )
    if last.status.code == CODE_OK:
        placed.append(last.command.key)
    await env.send(delete(1, 24, other | 0x100), expect=OK_ONLY)
    all_ports(env, source, valid_rate=0.1)
    await drain(env, "pool full", placed, before)

    # Free words exactly equal to VRF 1's unmet minimum
    before = await snapshot(env)
    placed, refused = await fill(env, keys[:40], nh=4000, codes=OK_ONLY)
    await env.cycles(200)
    free = await env.read(reg.pool_free(LF1)) & 0x1FFFF
    taken = (await usage(env, 1, LF1))[0]
    await env.write(reg.pool_limit(1, LF1), (lf1_words << 16) | min(taken + free, 0xFFFF))
    for key in keys[40:44]:
        await env.send(add(*key, 4050), expect=(CODE_FULL,))
    record = await env.send(add(1, 24, other | 0x300, 994), expect=OK_OR_FULL)
    env.log.info("VRF 1 minimum %d with %d words free: VRF 1 add %s", taken + free, free, record.status.name)
    await drain(env, "VRF 1 minimum", placed, before)
    await restore_limits(env)
    await wait_merged(env)
    await env.drain_lookups()
    await check_no_charges(env)
    env.check()


# -----------------------------------------------------------------------------
# VRF enable toggled under load
# -----------------------------------------------------------------------------


async def vrf_enable_under_load(dut, toggles=200):
    env, generator = await start(dut, "vrf_enable_under_load")
    routes = {
        (0, 0, 0): 1100,
        (0, 8, 0x0A000000): 1101,
        (0, 24, 0x0A010200): 1102,
        (0, 32, 0x0A010203): 1103,
        (1, 0, 0): 1110,
        (1, 16, 0x0A010000): 1111,
        (1, 28, 0x0A010200): 1112,
    }
    await load(env, routes)
    await wait_merged(env)
    addresses = route_addresses(generator, list(routes), per_route=3)
    all_ports(env, address_source(env, generator, addresses, vrfs=(0, 1)))
    await env.cycles(100)

    writes = []
    for index in range(toggles):
        value = generator.randrange(4)
        strobe = 0xF if index % 5 else generator.choice((0x1, 0xE))
        await env.write(reg.VRF_ENABLE, value, strobe=strobe)
        writes.append(env.apb_accesses[-1][0])
        if index % 10 == 9:
            key = (generator.randrange(2), 24, 0x0A010000 | generator.randrange(256) << 8)
            await env.send(add(*key, 1120 + index), expect=(CODE_OK, CODE_MALFORMED), wait=False)
        await env.cycles(generator.choice((0, 1, 2, 5, 13, 40)))
    await env.write(reg.VRF_ENABLE, 0x3)
    await env.drain_commands()
    await env.cycles(100)
    await env.drain_lookups()

    accepts = {accept for state in env.port for accept in state.accepts}
    for cycle in writes:
        if not accepts & {cycle - 1, cycle} or not accepts & {cycle + 1, cycle + 2}:
            env.error(f"no lookups accepted on both sides of the VRF_ENABLE write in cycle {cycle}")
    await wait_merged(env)
    await check_counter_values(env)
    env.log.info("%d VRF_ENABLE writes under load, %d results checked", len(writes), results(env))
    env.check()


# -----------------------------------------------------------------------------
# IS-1: the last shared entry and the eighth reserved one kept for deletes
# -----------------------------------------------------------------------------

SLOW_SHARE  = 31
IN_FLIGHT   = 3
SLASH9_BASE = 0x100


def slash9(index):
    return index << 23


async def send_decided(env, entries, pools, command):
    """One command with the code the model gives at its decision, at most IN_FLIGHT outstanding."""
    while len(env.outstanding) >= IN_FLIGHT:
        await env.cycles(1)
    code = entries.decide_with_pools(command, pools)
    await env.send(command, expect=(code,), wait=False)
    return code


async def check_occupancy(env, entries, name):
    occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
    if occupancy != entries.occupancy:
        env.error(f"{name}: DELTA_OCC reads {occupancy}, the model counts {entries.occupancy}")
    return occupancy


async def delta_last_entry(dut, adds=9):
    """VRF 1 past its reserve by adds, then VRF 0's deletes take the last shared entry, then VRF 1 deletes.

    Every entry is of length 1 to 9 and waits behind a /1 delete merged in
    slow group steps, so none retires while the buffer fills.
    """
    env, generator = await start(dut, "delta_last_entry")
    entries = DeltaEntries(env.num_vrf)
    pools = await env.pool_state()
    all_ports(env, address_source(env, generator, [slash9(SLASH9_BASE) | 1, 0x90000000, 0x01000001], vrfs=(0, 1)))
    await env.write(reg.MERGE_SHARE, SLOW_SHARE)

    # The /1 goes into merge first, so the /9s queue behind it
    await send_decided(env, entries, pools, delete(0, 1, 0))
    await env.drain_commands()
    await env.cycles(50)

    # VRF 1 adds past its reserve, each decided alone
    for index in range(adds):
        await send_decided(env, entries, pools, add(1, 9, slash9(index), 60 + index))
        await env.drain_commands()
    env.log.info("delta last entry: VRF 1 holds %d reserved entries and %d shared ones",
                 entries.reserved_used[1], entries.shared_used)

    # VRF 0 deletes until the model refuses one, and one more
    index = SLASH9_BASE
    refusals = 0
    while refusals < 2:
        if await send_decided(env, entries, pools, delete(0, 9, slash9(index))) == CODE_FULL:
            refusals += 1
        index += 1
        if index >= 512:
            raise TestFailure("VRF 0 ran out of /9 keys before the model refused a delete")
    await env.drain_commands()
    await check_occupancy(env, entries, "VRF 0 at the last shared entry")
    env.log.info("delta last entry: VRF 0 sent %d deletes, %d shared entries free",
                 index - SLASH9_BASE, entries.shared_free)

    # VRF 1 is refused an add, and still deletes into its eighth reserved entry
    cases = (add(1, 9, slash9(16), 80), delete(1, 9, slash9(17)), delete(1, 9, slash9(18)))
    for command in cases:
        await send_decided(env, entries, pools, command)
        await env.drain_commands()
    occupancy = await check_occupancy(env, entries, "after the VRF 1 delete")
    env.log.info("delta last entry: VRF 1 add, delete and delete answered %s, DELTA_OCC %d",
               "/".join(env.records[command.seq].status.name for command in cases), occupancy)

    # A reset empties the buffer far sooner than the merges would
    await env.reset(cycles=3)
    await env.send(add(0, 24, 0x90000000, 90), expect=OK_ONLY)
    await env.cycles(100)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# IS-2: DELTA_OCC counts an entry from its decision
# -----------------------------------------------------------------------------


async def held_occupancy(env, entries, name, reads=4, gap=60):
    """DELTA_OCC read while the status stream is held, each against the model."""
    for _ in range(reads):
        await check_occupancy(env, entries, name)
        await env.cycles(gap)


async def delta_occ_decision(dut):
    """Statuses held on sts_tready: a decided add counts, a queued one and a refused one do not."""
    env, generator = await start(dut, "delta_occ_decision")
    entries = DeltaEntries(env.num_vrf)
    all_ports(env, address_source(env, generator, [0x0A010203, 0x0B010001, 0xC0000201], vrfs=(0, 1)))
    await env.write(reg.pool_limit(1, LF2), 0)
    pools = await env.pool_state()
    gate = StatusGate(env)
    await gate.close()

    # An add refused by the memory check holds no entry while its status waits
    refused = add(1, 24, 0x0B010000, 71)
    await env.send(refused, expect=(entries.decide_with_pools(refused, pools),), wait=False)
    await gate.wait_valid()
    await held_occupancy(env, entries, "refused add held")
    await gate.pulse()
    await env.wait_status(refused.seq)

    # A decided add counts before its commit, and a command queued behind it does not
    first = add(0, 24, 0x0A010200, 72)
    await env.send(first, expect=(entries.decide_with_pools(first, pools),), wait=False)
    await gate.wait_valid()
    await held_occupancy(env, entries, "decided add held")
    second = add(1, 16, 0x0B010000, 73)
    expected = copy.deepcopy(entries).decide_with_pools(second, copy.deepcopy(pools))
    await env.send(second, expect=(expected,), wait=False)
    await env.cycles(100)
    await held_occupancy(env, entries, "decided add held, second queued")
    await env.write(reg.DELTA_PEAK, 0)
    peak = await env.read(reg.DELTA_PEAK) & 0x1FF
    if peak != entries.occupancy:
        env.error(f"DELTA_PEAK reads {peak} after a write with {entries.occupancy} entries decided")


    # The pulse starts on a clock edge, where the status monitor samples it
    await env.cycles(1)
    await gate.pulse()
    await env.wait_status(first.seq)
    entries.decide_with_pools(second, pools)
    await gate.open()
    await env.wait_status(second.seq)
    env.log.info("delta occ decision: DELTA_PEAK %d with one add decided and its status held", peak)

    await wait_merged(env)
    await env.write(reg.pool_limit(1, LF2), env.map[reg.pool_limit(1, LF2)].reset)
    await env.cycles(100)
    await env.drain_lookups()
    env.check()
