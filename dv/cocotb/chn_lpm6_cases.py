# =============================================================================
# chn_lpm6_cases.py : top-level test bodies of the IPv6 engine
# =============================================================================

import bisect
import ipaddress
import random

import cocotb
from cocotb.triggers import RisingEdge

from chn_lpm6_env import CREDITS, LATENCY, Lpm6Env, add, delete, modify
from chn_lpm6_model import (
    CODE_FULL,
    CODE_MALFORMED,
    CODE_OK,
    CODE_QUOTA,
    NUM_POOLS,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    PoolState,
    format_prefix,
    pool_name,
)
from chn_lpm6_model import registers as reg
from chn_lpm6_model.pools import ownable_pages
from chn_routes6 import SEEDS, Churn, below, near_misses, route_addresses, small_table

OK_ONLY         = (CODE_OK,)
DECIDED         = (CODE_OK, CODE_QUOTA, CODE_FULL)
SETTLE          = 200
UPDATE_LIMIT    = 16000
SHARE_LIMIT     = 7 / 8
WAIT_LIMIT      = 8
MERGE_LIMIT     = 200000
ROUTES_MASK     = 0x3FFFF
STALL_MALFORMED = 6

# Terms of the specification's retire bound at MERGE_SHARE 8
MERGE_CYCLES  = 3550
RETURN_CYCLES = 1330


def net(text):
    """(len, prefix) of an IPv6 network in text."""
    network = ipaddress.IPv6Network(text)
    return network.prefixlen, int(network.network_address)


def ip(text):
    return int(ipaddress.IPv6Address(text))


async def start(dut, seed_name, **options):
    env = Lpm6Env(dut, SEEDS[seed_name])
    await env.start(**options)
    return env


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def address_source(generator, addresses):
    """Lookups drawn from (vrf, address) pairs."""

    def source():
        return generator.choice(addresses)

    return source


def plan_source(generator, plans, stray=0.05):
    vrfs = sorted(plans)

    def source():
        vrf = generator.choice(vrfs)
        if generator.random() < stray:
            return (vrf, generator.getrandbits(128))
        return (vrf, plans[vrf].address())

    return source


def probe_addresses(generator, keys, per_route=2):
    """Addresses in and around every route, and near misses of its skipped bytes."""
    addresses = route_addresses(generator, keys, per_route)
    for vrf, length, prefix in keys:
        if length > 24:
            addresses += near_misses(generator, vrf, prefix, length, 2)
    return addresses


async def load(env, routes, expect=OK_ONLY, window=4):
    """Add {(vrf, len, prefix): nh}, a few at a time; an add refused full is sent again once the buffer drains.

    Returns the last record of every route.
    """
    last = {}
    pending = list(routes.items())
    for _ in range(4):
        records = []
        for (vrf, length, prefix), nh in pending:
            while len(env.outstanding) >= window:
                await env.cycles(1)
            records.append(await env.send(add(vrf, length, prefix, nh), expect=expect + (CODE_FULL,), wait=False))
        await env.drain_commands()
        last.update((record.command.key, record) for record in records)
        pending = [(record.command.key, record.command.nh) for record in records if record.status.code == CODE_FULL]
        if not pending:
            break
        env.full_retries += len(pending)
        await env.wait_merged()
        await env.cycles(SETTLE)
    for key, nh in pending:
        if CODE_FULL not in expect:
            env.error(f"add vrf {key[0]} {format_prefix(key[2], key[1])}: still refused full after retries")
    return last


async def at_rest(env, check_counts=True):
    """Every entry retired and reclaimed: pool registers add up and route counts match the model."""
    await env.wait_merged()
    await env.cycles(SETTLE)
    state = await env.know_pools()
    if check_counts:
        await check_route_counts(env, "at rest")
    return state


async def check_route_counts(env, what):
    """VRF_ROUTES of every VRF against the model, once every entry has retired."""
    for vrf in range(env.num_vrf):
        seen = await env.read(reg.vrf_routes(vrf)) & ROUTES_MASK
        expected = env.table.count(vrf)
        if seen != expected:
            env.error(f"{what}: VRF_ROUTES[{vrf}] reads {seen}, the model has {expected} routes")


async def check_counters(env):
    """Lookup and status counters against the monitors' counts since reset."""
    await env.drain_lookups()
    for port, state in enumerate(env.port):
        for address, expected in ((reg.lookups(port), state.results), (reg.hits(port), state.hits)):
            seen = await env.read(address)
            if seen != expected:
                env.error(f"{env.map.name(address)} reads {seen}, expected {expected}")
    for address, expected in zip(reg.STS_COUNTERS, env.status_counts):
        seen = await env.read(address)
        if seen != expected:
            env.error(f"{env.map.name(address)} reads {seen}, expected {expected}")


async def windows_covered(env, commits, half=20):
    """Every port saw accepts on both sides of every commit cycle, once their results are in."""
    await env.cycles(LATENCY + half + 10)
    for cycle in commits:
        for port, state in enumerate(env.port):
            first = bisect.bisect_left(state.accepts, cycle - half)
            middle = bisect.bisect_right(state.accepts, cycle)
            last = bisect.bisect_right(state.accepts, cycle + half)
            if first == middle or middle == last:
                env.error(f"port {port}: no lookups accepted around the commit in cycle {cycle}")


async def send_all(env, commands, expect=OK_ONLY, gap=(0, 0)):
    """Send commands one at a time; returns the commit cycles of those answered ok.

    Pending adds hold pages, so an add refused full is sent again alone once
    the delta buffer has drained.
    """
    commits = []
    for command in commands:
        record = await env.send(command, expect=expect + (CODE_FULL,))
        if record.status.code == CODE_FULL and CODE_FULL not in expect:
            env.full_retries += 1
            await env.wait_merged()
            await env.cycles(SETTLE)
            command.seq = 0
            record = await env.send(command, expect=expect)
        if record.status.code == CODE_OK:
            commits.append(record.status_cycle)
        if gap[1]:
            await env.cycles(env.rng.randint(*gap))
    return commits


async def finish(env, counters=False):
    await env.drain_commands()
    await env.drain_lookups()
    if counters:
        await check_counters(env)
    minimum, maximum = env.latency_summary()
    if minimum is not None:
        env.figure("transfer to result %d to %d cycles (accept to result fixed at %d)", minimum, maximum, LATENCY)
    env.check()


async def retire_time(env, record, limit=3 * UPDATE_LIMIT):
    """Cycles from a command's commit until DELTA_OCC reads 0."""
    await env.wait_merged(limit=limit, poll=8)
    return env.apb_accesses[-1][0] - record.status_cycle


async def route_retire_time(env, record, before, limit=3 * UPDATE_LIMIT):
    """Cycles from the commit of an add of a new route until VRF_ROUTES of its VRF moves off before."""
    vrf = record.command.vrf
    while True:
        seen = await env.read(reg.vrf_routes(vrf)) & ROUTES_MASK
        waited = env.apb_accesses[-1][0] - record.status_cycle
        if seen != before:
            return waited
        if waited > limit:
            env.error(f"{record.command}: VRF_ROUTES[{vrf}] still reads {before} {waited} cycles after the commit")
            return waited
        await env.cycles(8)


# -----------------------------------------------------------------------------
# 1. Registers
# -----------------------------------------------------------------------------


async def init_registers(dut):
    env = Lpm6Env(dut, SEEDS["registers"])
    env.check_init_time = True
    await env.start()
    generator = random.Random(SEEDS["registers"])

    # Reset values
    status = await env.read(reg.STATUS)
    if status != 1:
        env.error(f"STATUS reads 0x{status:x} once the ports are ready, expected 1")
    for register in env.map:
        if register.reset is None or register.address == reg.STATUS:
            continue
        seen = await env.read(register.address)
        if seen != register.reset:
            env.error(f"{register.name} reads 0x{seen:x} after reset, expected 0x{register.reset:x}")
    await env.know_pools()

    # Read and write
    for register in env.map:
        if register.access != "RW":
            continue
        for _ in range(3):
            value = generator.getrandbits(32)
            refused = env.write_refused(register.address, value, 0xF)
            old = env.shadow[register.address]
            await env.write(register.address, value)
            expected = old if refused else value & register.mask
            seen = await env.read(register.address)
            if register.address == reg.DELTA_PEAK:
                expected = await env.read(reg.DELTA_OCC)
            if seen != expected:
                env.error(f"{register.name} reads 0x{seen:x} after writing 0x{value:x}, expected 0x{expected:x}")
        if register.reset is not None:
            await env.write(register.address, register.reset)

    # Byte strobes
    await env.write(reg.VRF_MAX, 0x1FF)
    await env.write(reg.VRF_MAX, 0x00, strobe=0x2)
    seen = await env.read(reg.VRF_MAX)
    if seen != 0xFF:
        env.error(f"VRF_MAX[0] reads 0x{seen:x} after a byte-1 write of 0, expected 0xff")
    await env.write(reg.MERGE_SHARE, 0x1, strobe=0x2)
    await env.write(reg.MERGE_SHARE, 0x101, strobe=0x1, error=True)

    # Refused accesses
    for address in env.map.unmapped_samples():
        await env.read(address, error=True)
        await env.write(address, 0x5, error=True)
    for register in env.map:
        if register.access == "RO":
            await env.write(register.address, generator.getrandbits(32), error=True)
    for value in (0, 1, 29, 31, reg.pool_select(0, env.num_vrf), reg.pool_select(28, 15)):
        await env.write(reg.MERGE_SHARE if value < 2 else reg.POOL_SELECT, value, error=True)
    await env.write(reg.port_weight(2), 0, error=True)

    # Counters clear on any write
    await env.send(add(0, *net("2001:db8:1::/48"), 7), expect=OK_ONLY)
    await env.send(Command(0, 0, 0, 0), expect=(CODE_MALFORMED,), fallback=False)
    env.all_ports(lambda: (0, ip("2001:db8:1::5")))
    await env.cycles(300)
    await check_counters(env)
    for address in (*reg.STS_COUNTERS, reg.lookups(1), reg.hits(1), reg.MERGES):
        await env.write(address, 0xFFFFFFFF, strobe=generator.randrange(16))
    for address in (*reg.STS_COUNTERS, reg.lookups(1), reg.hits(1)):
        seen = await env.read(address)
        if seen != 0:
            env.error(f"{env.map.name(address)} reads {seen} after a clearing write")
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 2. Commands
# -----------------------------------------------------------------------------


async def pool_query_wait(dut):
    """Each pool read through a POOL_FREE read issued right behind its POOL_SELECT write, on an empty table."""
    env = await start(dut, "corners")
    state = PoolState.empty(env.num_vrf, env.pool_shift)
    for pool in range(NUM_POOLS):
        env.apb.write_nowait(reg.POOL_SELECT, reg.pool_select(pool, pool % env.num_vrf))
        free = await env.apb.read(reg.POOL_FREE) & 0x1FFF
        if free != state.free[pool]:
            env.error(f"{pool_name(pool)}: POOL_FREE read behind its select returned {free}, expected {state.free[pool]}")
    await finish(env)


async def command_errors(dut):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"])
    site = net("2001:db8:1::/48")[1]
    base = {(0, 48, site): 100, (0, 64, site | 1 << 64): 101, (1, 0, 0): 102}
    await load(env, base)
    addresses = probe_addresses(generator, list(base))
    env.all_ports(address_source(generator, addresses), valid_rate=0.5)

    prefix = site | 7 << 64
    malformed = [
        Command(0, 0, 64, prefix, 1),
        Command(4, 0, 64, prefix, 1),
        Command(15, 0, 64, prefix, 1),
        Command(OP_ADD, 0, 129, prefix, 1),
        Command(OP_ADD, 0, 255, 0, 1),
        Command(OP_ADD, 0, 64, prefix | 1 << 63, 1),
        Command(OP_ADD, 0, 127, prefix | 1, 1),
        Command(OP_ADD, 0, 0, 1, 1),
        Command(OP_MODIFY, 0, 120, prefix | 0x80, 1),
        Command(OP_ADD, 2, 64, prefix, 1),
        Command(OP_ADD, 15, 64, prefix, 1),
        Command(OP_DELETE, 0, 64, site | 1 << 64, fb_valid=1, fb_len=64, fb_nh=100),
        Command(OP_DELETE, 0, 64, site | 1 << 64, fb_valid=1, fb_len=96, fb_nh=100),
        Command(OP_DELETE, 1, 0, 0, fb_valid=1, fb_len=0, fb_nh=5),
        Command(OP_DELETE, 3, 48, site),
    ]
    for command in malformed:
        await env.send(command, expect=(CODE_MALFORMED,), fallback=False)

    for beats in (1, 3, 4):
        await env.send(add(0, 64, prefix, 7), expect=(CODE_MALFORMED,), beats=beats)
    await env.send(add(0, 64, prefix, 8), expect=OK_ONLY)

    await env.write(reg.VRF_ENABLE, 0x1)
    await env.send(add(1, 64, prefix, 7), expect=(CODE_MALFORMED,))
    await env.write(reg.VRF_ENABLE, env.map.vrf_bits)

    reserved = add(0, 56, site | 0x44 << 64, 9)
    reserved.reserved = generator.getrandbits(128)
    await env.send(reserved, expect=OK_ONLY)
    await env.send(delete(0, 56, site | 0x44 << 64), expect=OK_ONLY)
    await env.wait_merged()
    await quota_zero_maximum(env)
    await env.cycles(LATENCY + 20)
    await finish(env)


async def status_backpressure(dut, commands=60):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 1)
    routes, plans = small_table("small_table", sizes=(12, 8))
    await load(env, routes)
    env.all_ports(plan_source(generator, plans))
    churn = Churn("churn", plans)
    for phase, ready in enumerate((0.3, 0.05, 1.0, 0.6)):
        env.set_status_backpressure(ready)
        for _ in range(commands // 4):
            while len(env.outstanding) >= 6:
                await env.cycles(1)
            kind, key, nh = churn.pick(set(env.table.active()))
            command = add(*key, nh) if kind == "set" else delete(*key)
            await env.send(command, expect=DECIDED, wait=False)
            await env.cycles(generator.randrange(0, 30))
        if phase == 1:
            env.sts.pause = True
            await env.cycles(400)
            env.sts.pause = False
    env.set_status_backpressure(1.0)
    await env.drain_commands()
    await at_rest(env)
    await finish(env, counters=True)


async def queue_full(dut):
    """Hold status back so that one VRF queue fills, then release it."""
    env = await start(dut, "corners")
    env.all_ports(lambda: (0, env.rng.getrandbits(128)), valid_rate=0.3)
    site = net("2001:db8:9::/48")[1]
    env.sts.pause = True
    records = []
    for index in range(8):
        records.append(await env.send(add(0, 64, site | index << 64, 200 + index), wait=False))
    other = await env.send(add(1, 64, site, 300), wait=False)
    await env.cycles(400)
    env.sts.pause = False
    await env.drain_commands()
    # The first command may or may not have been decided when the fifth arrived
    first_status = min(record.status_cycle for record in records)
    for index, record in enumerate(records):
        code = record.status.code
        in_stall = 0 <= record.transfer < first_status
        if index < 4 and code != CODE_OK:
            env.error(f"queue full: command {index} answered {record.status.name}, expected ok")
        if index >= 5 and in_stall and code != CODE_FULL:
            env.error(f"queue full: command {index} arrived with 4 queued and answered {record.status.name}")
    if other.status.code != CODE_OK:
        env.error(f"queue full: the VRF 1 command behind the full VRF 0 queue answered {other.status.name}")
    await finish(env)


# -----------------------------------------------------------------------------
# 3. Tables at full rate
# -----------------------------------------------------------------------------


async def default_route_under_load(dut, rounds=4):
    """Every port at full rate on an empty table, then the default route added, changed and deleted."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 2)
    # VRFs 2 and 3 are absent in the reduced build and must miss
    env.all_ports(lambda: (generator.choice((0, 0, 1, 1, 2, 3)), generator.getrandbits(128)))
    await env.cycles(400)
    commits = []
    for index in range(rounds):
        commits += await send_all(env, [add(0, 0, 0, 10 + index), modify(0, 0, 0, 20 + index)], gap=(100, 200))
        if index % 2:
            commits += await send_all(env, [add(1, 0, 0, 30 + index), delete(1, 0, 0)], gap=(50, 150))
        commits += await send_all(env, [delete(0, 0, 0)], gap=(100, 200))

    # VRF 1 disabled and enabled again under load
    commits += await send_all(env, [add(1, 0, 0, 60)])
    for enable in (0x1, env.map.vrf_bits):
        await env.cycles(env.rng.randint(150, 300))
        await env.write(reg.VRF_ENABLE, enable)
    await send_all(env, [add(1, 0, 0, 61)], expect=(CODE_OK,))
    await windows_covered(env, commits)
    begin = env.cycle - 400
    accepted = sum(1 for state in env.port for accept in state.accepts if accept >= begin)
    env.figure("%d lookups accepted in the last 400 cycles on an empty table", accepted)
    await at_rest(env)
    await finish(env, counters=True)


async def small_table_full_rate(dut, cycles=3000):
    env = await start(dut, "small_table")
    generator = random.Random(SEEDS["lookup_mix"])
    routes, plans = small_table()
    await load(env, routes)
    state = await at_rest(env)
    for pool in range(NUM_POOLS):
        owned = [state.owned[vrf][pool] for vrf in range(env.num_vrf)]
        if any(owned):
            env.figure("small table: %s owns %s of %d pages", pool_name(pool), owned, state.pages[pool])
    addresses = probe_addresses(generator, list(routes))
    env.all_ports(address_source(generator, addresses))
    await env.cycles(cycles)
    await finish(env, counters=True)


async def churn(dut, commands=300, window=4, ready_rate=0.7):
    env = await start(dut, "churn")
    generator = random.Random(SEEDS["churn_lookups"])
    routes, plans = small_table("churn", sizes=(10, 10))
    await load(env, routes)
    env.all_ports(plan_source(generator, plans), credit_rate=0.9)
    env.set_status_backpressure(ready_rate)
    picker = Churn("churn", plans)
    for _ in range(commands):
        while len(env.outstanding) >= window:
            await env.cycles(1)
        kind, key, nh = picker.pick(set(env.table.active()))
        command = add(*key, nh) if kind == "set" else delete(*key)
        await env.send(command, expect=DECIDED, wait=False)
        await env.cycles(generator.randrange(0, 40))
    env.set_status_backpressure(1.0)
    await env.drain_commands()
    await at_rest(env)
    await finish(env, counters=True)


# -----------------------------------------------------------------------------
# 4. Corner cases of the trie
# -----------------------------------------------------------------------------


async def corner_run(env, generator, keys, commands, gap=(40, 160)):
    """Lookups at full rate around keys while commands are sent one at a time."""
    addresses = probe_addresses(generator, keys, per_route=3)
    env.all_ports(address_source(generator, addresses))
    await env.cycles(200)
    commits = await send_all(env, commands, gap=gap)
    await windows_covered(env, commits)
    return commits


async def default_and_host(dut):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 3)
    host = net("2001:db8:5:6:7:8:9:a/128")
    keys = [(0, 0, 0), (0, *host), (1, *host)]
    commands = [add(0, 0, 0, 1), add(0, *host, 2), modify(0, 0, 0, 3), delete(0, *host), add(0, *host, 4)]
    commands += [delete(0, 0, 0), add(1, *host, 5), delete(0, *host), add(0, 0, 0, 6), delete(1, *host)]
    await corner_run(env, generator, keys, commands)
    await env.wait_merged()
    await corner_run(env, generator, keys, [add(0, *host, 7), delete(0, 0, 0), delete(0, *host)], gap=(0, 5))
    await at_rest(env)
    await finish(env)


async def host_churn_under_route(dut, rounds=12):
    """A /128 added and deleted over and over under a /64 under a /48."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 4)
    site, subnet, host = net("2001:db8:1::/48"), net("2001:db8:1:100::/64"), net("2001:db8:1:100::1/128")
    await load(env, {(0, *site): 48, (0, *subnet): 64})
    commands = []
    for index in range(rounds):
        commands += [add(0, *host, 128 + index), delete(0, *host)]
    keys = [(0, *site), (0, *subnet), (0, *host)]
    await corner_run(env, generator, keys, commands, gap=(0, 300))
    await at_rest(env)
    await finish(env)


async def branch_insert_and_collapse(dut):
    """Siblings that part below an existing node create branch nodes; their deletes collapse them."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 5)
    first = net("2001:db8:1:100::/64")
    siblings = [net(text) for text in ("2001:db8:1:200::/64", "2001:db8:2:100::/64", "2001:db9::/64", "2001:db8:1:100:8000::/65")]
    keys = [(0, *first)] + [(0, *sibling) for sibling in siblings]
    commands = [add(0, *first, 1)]
    for index, sibling in enumerate(siblings):
        commands += [add(0, *sibling, 10 + index)]
    for sibling in reversed(siblings):
        commands += [delete(0, *sibling)]
    for index, sibling in enumerate(siblings):
        commands += [add(0, *sibling, 20 + index), delete(0, *sibling)]
    await corner_run(env, generator, keys, commands, gap=(0, 800))
    await at_rest(env)
    await finish(env)


async def long_skip(dut):
    """Routes whose paths skip eight or more bytes, alone in their VRF."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 6)
    host, wide, link = net("2400:1::5/128"), net("2400:1:0:0:ff00::/80"), net("3000:0:0:0:0:0:1:0/127")
    keys = [(1, *host), (1, *wide), (0, *link)]
    commands = [add(1, *host, 1), add(0, *link, 2), add(1, *wide, 3), delete(1, *host), add(1, *host, 4)]
    commands += [delete(1, *wide), delete(0, *link), delete(1, *host)]
    await corner_run(env, generator, keys, commands, gap=(0, 600))
    await at_rest(env)
    await finish(env)


async def near_miss_paths(dut, cycles=2500):
    """Lookups that match a node's path in every byte but one skipped byte, the last one above all."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 7)
    routes = {(0, *net("2400:1::5/128")): 1, (0, *net("2400:1::/32")): 2, (0, *net("2400:1:0:0:1::/80")): 3}
    routes[(1, *net("2a00:aa:bb:cc:dd:ee:ff:0/112"))] = 4
    await load(env, routes)
    await env.wait_merged()
    addresses = []
    for vrf, length, prefix in routes:
        last = (length - 1) // 8 - 1
        for _ in range(6):
            addresses += near_misses(generator, vrf, prefix, length, last)
        addresses += near_misses(generator, vrf, prefix, length, 2)
        addresses.append((vrf, below(generator, prefix, length, 128)))
    env.all_ports(address_source(generator, addresses))
    await env.cycles(cycles)
    await finish(env)


async def covering_route(dut):
    """Routes added above existing deeper nodes, whose covers change, then removed again."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 8)
    deep = {(0, *net("2001:db8:1:100::/64")): 1, (0, *net("2001:db8:1:100::9/128")): 2, (0, *net("2001:db8:1:1f0::/60")): 3}
    await load(env, deep)
    await env.wait_merged()
    covers = [net(text) for text in ("2001:db8:1:100::/56", "2001:db8:1::/48", "2001:db8:1:100::/63", "2001:db8::/32")]
    commands = [add(0, *cover, 10 + index) for index, cover in enumerate(covers)]
    commands += [modify(0, *covers[0], 30), delete(0, *covers[1]), delete(0, *covers[0])]
    commands += [delete(0, *covers[2]), delete(0, *covers[3])]
    await corner_run(env, generator, list(deep) + [(0, *cover) for cover in covers], commands, gap=(0, 900))
    await at_rest(env)
    await finish(env)


async def dense_rewrite_stage15(dut, hosts=10):
    """Hosts of one /120 make its stage-15 chunk go sparse to dense and back while lookups run."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 9)
    block = net("2001:db8:77::100/120")[1]
    lasts = generator.sample(range(256), hosts)
    keys = [(0, 128, block | last) for last in lasts] + [(0, 120, block)]
    commands = [add(0, 128, block | last, 40 + index) for index, last in enumerate(lasts)]
    commands += [delete(0, 128, block | last) for last in lasts[::2]]
    commands += [add(0, 120, block, 90)] + [delete(0, 128, block | last) for last in lasts[1::2]]
    await corner_run(env, generator, keys, commands, gap=(0, 60))
    await at_rest(env)
    await finish(env)


async def stage15_dense_steps(dut, hosts=12):
    """Hosts of one /120 merged one at a time, so its stage-15 chunk is rebuilt sparse to dense and back."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 24)
    block = net("2001:db8:78::100/120")[1]
    keys = [(0, 128, block | last) for last in generator.sample(range(256), hosts)]
    env.all_ports(address_source(generator, probe_addresses(generator, keys, per_route=3)))
    await env.cycles(SETTLE)
    commits = []
    for index, key in enumerate(keys):
        commits += await send_all(env, [add(*key, 40 + index)])
        await env.wait_merged()
    for key in keys:
        commits += await send_all(env, [delete(*key)])
        await env.wait_merged()
    await windows_covered(env, commits)
    await at_rest(env)
    await finish(env)


async def delete_with_specifics(dut):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 10)
    routes = {(0, *net(text)): index + 1 for index, text in enumerate(
        ("::/0", "2001:db8::/32", "2001:db8:1::/48", "2001:db8:1:100::/56", "2001:db8:1:100::/64",
         "2001:db8:1:1ff::/64", "2001:db8:1:100::7/128", "2001:db8:1::2/127"))}
    await load(env, routes)
    await env.wait_merged()
    order = [net(text) for text in ("2001:db8:1::/48", "2001:db8:1:100::/56", "2001:db8::/32", "::/0")]
    commands = [delete(0, *key) for key in order] + [add(0, *order[1], 70), add(0, *order[0], 71)]
    await corner_run(env, generator, list(routes), commands, gap=(0, 1200))
    await at_rest(env)
    await finish(env)


async def fallback_rewrite(dut, rounds=6):
    """Deletes left pending while commands on covering prefixes commit and rewrite their fallbacks."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 13)
    site, building, subnet, host = (net(text) for text in (
        "2001:db8:1::/48", "2001:db8:1:100::/56", "2001:db8:1:100::/64", "2001:db8:1:100::5/128"))
    wide = net("2001:db8::/32")
    await load(env, {(0, *site): 48, (0, *subnet): 64, (0, *host): 128})
    await env.wait_merged()
    keys = [(0, *key) for key in (site, building, subnet, host, wide)]
    env.all_ports(address_source(generator, probe_addresses(generator, keys, per_route=4)))
    await env.write(reg.MERGE_SHARE, 31)
    commits = []
    for index in range(rounds):
        sequence = [delete(0, *host), delete(0, *subnet), add(0, *building, 56 + index), modify(0, *wide, 32 + index)]
        sequence += [delete(0, *building), delete(0, *site), add(0, *site, 48 + index), add(0, *subnet, 64 + index)]
        sequence += [add(0, *host, 128 + index), delete(0, *wide)]
        for command in sequence:
            record = await env.send(command, expect=DECIDED)
            if record.status.code == CODE_OK:
                commits.append(record.status_cycle)
        await env.cycles(generator.randrange(0, 400))
    await env.write(reg.MERGE_SHARE, 8)
    await windows_covered(env, commits)
    await at_rest(env)
    await finish(env)


async def same_key_burst(dut, rounds=8):
    """Add, modify and delete of one key back to back, each on the entry of the last or a new one."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 14)
    keys = [(0, *net("2001:db8:1:100::/64")), (0, *net("2001:db8:1:100::1/128")), (1, 0, 0), (1, *net("2001:db8::/32"))]
    env.all_ports(address_source(generator, probe_addresses(generator, keys, per_route=4)))
    await env.cycles(200)
    for index in range(rounds):
        key = keys[index % len(keys)]
        sequence = [add(*key, 10 + index), modify(*key, 20 + index), delete(*key), add(*key, 30 + index)]
        sequence += [delete(*key)] if index % 2 else [modify(*key, 40 + index)]
        for command in sequence:
            await env.send(command, expect=DECIDED)
        await env.cycles(generator.randrange(0, 1500))
    await at_rest(env)
    await finish(env)


async def delta_full(dut, deletes=320):
    """VRF 0 fills the delta buffer with deletes of absent hosts; VRF 1 still has its reserved entries."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 15)
    base = net("2001:db8:dead::/48")[1]
    env.all_ports(lambda: (generator.randrange(2), below(generator, base, 48, 128)))
    await env.write(reg.MERGE_SHARE, 31)
    peak = 0
    records = []
    for index in range(deletes):
        while len(env.outstanding) >= 4:
            await env.cycles(1)
        records.append(await env.send(delete(0, 128, base | index << 16), expect=DECIDED, wait=False))
        if index % 32 == 31:
            peak = max(peak, await env.occupancy())
    await env.drain_commands()
    refused = sum(1 for record in records if record.status.code == CODE_FULL)
    for index in range(4):
        await env.send(add(1, 128, base | index, 70 + index), expect=OK_ONLY)
    await env.send(add(0, 64, base | 1 << 64, 80), expect=DECIDED)
    env.figure("delta full: DELTA_OCC reached %d, %d deletes refused full", peak, refused)
    seen_peak = await env.read(reg.DELTA_PEAK) & 0x1FF
    if seen_peak < peak or seen_peak > 256:
        env.error(f"DELTA_PEAK reads {seen_peak}, DELTA_OCC was seen at {peak}")
    await env.write(reg.MERGE_SHARE, 8)
    await at_rest(env)
    await finish(env)


async def long_entry_steps(dut):
    """Entries of length 8 and 9 merged group by group at full lookup load while short entries commit."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 12)
    longs = [net("2000::/8"), net("2080::/9")]
    shorts = [net(text) for text in ("2001:db8::/32", "2001:db8:1::/48", "2081::/16", "20ff:1::/64", "2000::1/128")]
    keys = [(0, *key) for key in longs + shorts]
    addresses = probe_addresses(generator, keys) + [(0, generator.getrandbits(121) | 0x20 << 120) for _ in range(200)]
    env.all_ports(address_source(generator, addresses))
    await env.cycles(200)
    commits = []
    for index, key in enumerate(longs):
        commits += await send_all(env, [add(0, *key, 10 + index)])
        for offset, short in enumerate(shorts):
            await env.cycles(generator.randrange(100, 400))
            commits += await send_all(env, [add(0, *short, 20 + 5 * index + offset)])
    commits += await send_all(env, [delete(0, *longs[0])], gap=(0, 200))
    for short in shorts[::2]:
        commits += await send_all(env, [delete(0, *short)], gap=(50, 300))
    commits += await send_all(env, [delete(0, *longs[1])])
    await windows_covered(env, commits)
    await at_rest(env)
    await finish(env)


# -----------------------------------------------------------------------------
# 5. Quota
# -----------------------------------------------------------------------------


def host_keys(vrf, base, count, spread=True):
    """Distinct /128s; with spread, each in a /64 of its own so that it needs nodes of its own."""
    if spread:
        return [(vrf, 128, base | index << 64 | 1) for index in range(count)]
    return [(vrf, 128, base | index) for index in range(count)]


async def quota_while_other_updates(dut, commands=48):
    """VRF 0 runs into its maximum while VRF 1 keeps updating."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 11)
    await env.write(reg.vrf_max(0), 40)
    await env.write(reg.vrf_min(1), 64)
    await env.know_pools()
    base = {0: net("2001:db8:10::/48")[1], 1: net("2001:db8:20::/48")[1]}
    env.all_ports(lambda: (generator.randrange(2), below(generator, base[generator.randrange(2)], 48, 128)))
    refused = {0: 0, 1: 0}
    for index in range(commands):
        vrf = 1 if index % 4 == 0 else 0
        key = (vrf, 64, base[vrf] | generator.randrange(1 << 16) << 64)
        record = await env.send(add(*key, 100 + index), expect=DECIDED)
        if record.status.code != CODE_OK:
            refused[vrf] += 1
        await env.cycles(generator.randrange(0, 200))
    state = await at_rest(env)
    for pool in range(NUM_POOLS):
        if state.owned[0][pool] > state.maximum(0, pool):
            env.error(f"VRF 0 owns {state.owned[0][pool]} pages of {pool_name(pool)}, its maximum is {state.maximum(0, pool)}")
    if not refused[0]:
        env.error("VRF 0 never reached its maximum")
    env.figure("quota: VRF 0 refused %d, VRF 1 refused %d", refused[0], refused[1])
    await finish(env)


async def quota_zero_maximum(env):
    """A maximum of 0 refuses every add that holds pages, never a delete or the default route."""
    await env.write(reg.vrf_max(1), 0)
    for text in ("8000::/1", "2001:db8::/32", "2001:db8:1:1::/64", "2001:db8:1:1::1/128", "2001::/16"):
        await env.send(add(1, *net(text), 300), expect=(CODE_QUOTA,))
        await env.send(modify(1, *net(text), 301), expect=(CODE_QUOTA,))
    await env.send(add(1, 0, 0, 303), expect=OK_ONLY)
    await env.send(delete(1, *net("2001:db8:1:1::/64")), expect=OK_ONLY)
    await env.send(delete(1, 0, 0), expect=OK_ONLY)
    await env.write(reg.vrf_max(1), 256)


async def flood_hosts(env, vrf, base, limit):
    """Spread /128s of vrf sent back to back until one is refused; returns the keys added.

    Each pending add holds a page in every pool, so the holds fill the pools
    long before the merges do.
    """
    added = []
    for key in host_keys(vrf, base, limit):
        record = await env.send(add(*key, 500 + len(added)), expect=DECIDED)
        if record.status.code != CODE_OK:
            break
        added.append(key)
    return added


def update_bound(entries, borrows=0):
    """Retire bound of a short entry with no long entry ahead and entries merged up to and including its own."""
    return entries * MERGE_CYCLES + borrows * RETURN_CYCLES


# -----------------------------------------------------------------------------
# 6. Design review cases
# -----------------------------------------------------------------------------


async def review_v6_1(dut):
    """A node's cover when it gets a new parent, through a branch insert and through a collapse."""
    env = await start(dut, "review")
    generator = random.Random(SEEDS["review"] + 1)
    site = net("2001:db8:1::/48")
    first, second = net("2001:db8:1:100::/64"), net("2001:db8:1:200::/64")
    building = net("2001:db8:1:100::/56")
    keys = [(0, *site), (0, *first), (0, *second), (0, *building), (0, *net("2001:db8:1:1ff::1/128"))]
    probe = [(0, ip("2001:db8:1:1ff::1")), (0, ip("2001:db8:1:100::1")), (0, ip("2001:db8:1:2ff::1"))]

    # Branch insert, then S deleted with a miss fallback
    await send_all(env, [add(0, *site, 48), add(0, *first, 64), add(0, *second, 65), delete(0, *site)])
    await env.wait_merged()
    env.all_ports(address_source(generator, probe))
    await env.cycles(LATENCY + 200)
    await env.drain_lookups()
    await send_all(env, [delete(0, *first), delete(0, *second)])
    await env.wait_merged()

    # A /56 deleted so that its node collapses
    await send_all(env, [add(0, *site, 48), add(0, *building, 56), add(0, *first, 64), delete(0, *building)])
    await env.wait_merged()
    env.all_ports(address_source(generator, probe))
    await env.cycles(LATENCY + 200)
    await env.drain_lookups()
    await send_all(env, [delete(0, *first), delete(0, *site)])
    await env.wait_merged()

    # Both again with lookups at full rate through every commit
    commands = [add(0, *site, 48), add(0, *first, 64), add(0, *second, 65), delete(0, *site), add(0, *site, 49)]
    commands += [add(0, *building, 56), delete(0, *second), delete(0, *building), delete(0, *first), delete(0, *site)]
    await corner_run(env, generator, keys, commands, gap=(0, 2500))
    await at_rest(env)
    await finish(env)


async def review_v6_2(dut, dense=10):
    """A third and further /64 under one /48, sparse and dense, a /56 over them and a sibling at the parent's stage."""
    env = await start(dut, "review")
    generator = random.Random(SEEDS["review"] + 2)
    site = net("2001:db8:1::/48")
    subnets = [net(f"2001:db8:1:{index:x}00::/64") for index in (1, 2, 5, 3, 9, 0x11, 0x20, 0x40, 0x80, 0xc0)[:dense]]
    building = net("2001:db8:1:500::/56")
    keys = [(0, *site), (0, *building)] + [(0, *subnet) for subnet in subnets]
    probe = probe_addresses(generator, keys) + [(0, ip("2001:db8:1:ff00::1")), (0, ip("2001:db8:1:5ff::1"))]
    env.all_ports(address_source(generator, probe))
    await env.cycles(200)
    commands = [add(0, *site, 48)] + [add(0, *subnet, 64 + index) for index, subnet in enumerate(subnets[:3])]
    commands += [add(0, *building, 56), delete(0, *building)]
    commands += [add(0, *subnet, 80 + index) for index, subnet in enumerate(subnets[3:])]
    commands += [add(0, *building, 57)] + [delete(0, *subnet) for subnet in subnets[::2]]
    commits = await send_all(env, commands, gap=(0, 1500))
    await windows_covered(env, commits)
    await env.cycles(2000)
    await at_rest(env)
    await finish(env)


async def review_v6_3(dut):
    """VRF 0 fills the pools with pending /128s while VRF 1 adds within its minimum."""
    env = await start(dut, "review")
    generator = random.Random(SEEDS["review"] + 3)
    await env.write(reg.vrf_min(1), 64)
    await env.know_pools()
    bases = {0: net("2001:db8:a0::/48")[1], 1: net("2001:db8:b0::/48")[1]}
    env.all_ports(lambda: (generator.randrange(2), below(generator, bases[generator.randrange(2)], 48, 128)))
    filled = await flood_hosts(env, 0, bases[0], 40)
    ahead = await env.occupancy()
    env.figure("V6-3: VRF 0 had %d /128s committed before a refusal, %d entries pending", len(filled), ahead)

    # Merges take the VRFs in turn and no long entry is pending, so each VRF 1
    # add retires behind at most the rest of the VRF 0 entry in merge.
    bound = update_bound(2)
    times = []
    waiting = []
    for index, key in enumerate(host_keys(1, bases[1], 3)):
        before = await env.read(reg.vrf_routes(1)) & ROUTES_MASK
        waiting.append(await env.occupancy())
        record = await env.send(add(*key, 700 + index), expect=OK_ONLY)
        if record.status.code != CODE_OK:
            continue
        cycles = await route_retire_time(env, record, before, limit=4 * update_bound(ahead + 1))
        times.append(cycles)
        if cycles > bound:
            env.error(f"V6-3: VRF 1 add {index} within its minimum retired {cycles} cycles after its commit, bound {bound}")
    env.figure("V6-3: VRF 1 adds within its minimum retired in %s cycles, bound %d, with %s entries pending ahead", times, bound, waiting)
    await at_rest(env)
    await finish(env)


async def review_v6_4(dut):
    """A delete on the key of an add under merge with the pools at their reserve, and a long delete with LF1 full."""
    env = await start(dut, "review")
    generator = random.Random(SEEDS["review"] + 4)
    base = net("2001:db8:c0::/48")[1]
    env.all_ports(lambda: (0, below(generator, base, 48, 128)), valid_rate=0.3)
    filled = await flood_hosts(env, 0, base, 40)
    if not filled:
        env.error("V6-4: no /128 add was answered ok")
        await finish(env)
        return
    removal = await env.send(delete(*filled[-1]), expect=OK_ONLY)
    entries = await env.occupancy()
    cycles = await retire_time(env, removal, limit=4 * update_bound(entries, 1))

    # Only /128s are pending, so no step of a long entry is ahead
    bound = update_bound(entries, 1)
    env.figure("V6-4: delete of a pending add with the pools at their reserve retired in %d cycles, bound %d", cycles, bound)
    if cycles > bound:
        env.error(f"V6-4: the delete retired {cycles} cycles after its commit, bound {bound}")
    await at_rest(env)

    # LF1 pledged to VRF 1's minimum but for the hold of one long add of VRF 0,
    # so that a second long add is refused and the first is deleted
    state = await env.know_pools()
    await env.write(reg.vrf_min(1), -(-(state.free[0] - 2) * 256 // ownable_pages(0, state.pages[0])))
    first, second = net("8080::/9"), net("4100::/9")
    await env.send(add(0, *first, 901), expect=OK_ONLY)
    refused = await env.send(add(0, *second, 902), expect=DECIDED)
    await env.cycles(generator.randrange(20, 200))
    removal = await env.send(delete(0, *first), expect=OK_ONLY)
    cycles = await retire_time(env, removal, limit=MERGE_LIMIT)
    env.figure("V6-4: long /9 delete with LF1 pledged retired in %d cycles, the second /9 answered %s", cycles, refused.status.name)
    await env.write(reg.vrf_min(1), 0)
    await at_rest(env)
    await finish(env)


# -----------------------------------------------------------------------------
# 7. Reset
# -----------------------------------------------------------------------------


async def check_reset_values(env, addresses):
    for address in addresses:
        seen = await env.read(address)
        expected = env.map[address].reset
        if seen != expected:
            env.error(f"{env.map.name(address)} reads 0x{seen:x} after reset, expected 0x{expected:x}")


async def reset_mid_traffic(dut):
    env = await start(dut, "reset")
    env.check_init_time = True
    generator = random.Random(SEEDS["reset"])
    routes, plans = small_table("reset", sizes=(10, 10))
    await load(env, routes)
    env.all_ports(plan_source(generator, plans), credit_rate=0.8)
    await env.write(reg.MERGE_SHARE, 3)
    await env.write(reg.vrf_max(1), 100)
    picker = Churn("reset", plans)
    for _ in range(6):
        kind, key, nh = picker.pick(set())
        await env.send(add(*key, nh), expect=DECIDED, wait=False)
    await env.cycles(generator.randrange(5, 60))

    await env.reset(cycles=3)
    await check_reset_values(env, (reg.MERGE_SHARE, reg.VRF_ENABLE, reg.DELTA_OCC, reg.STS_OK, reg.vrf_max(1), reg.vrf_routes(0)))
    await env.cycles(300)
    await env.send(add(0, *net("2001:db8::/32"), 140), expect=OK_ONLY)
    await env.cycles(300)

    # Credits start again from CREDITS
    # Four saturated ports share one slot a cycle, so a port needs about
    # 4 x CREDITS cycles to spend its credits before it stops.
    await env.drain_lookups()
    env.all_ports(plan_source(generator, plans), credit_rate=0.0)
    await env.cycles(env.ports * CREDITS + LATENCY + 200)
    for port, state in enumerate(env.port):
        if state.results != CREDITS + len(state.returns):
            env.error(f"port {port}: {state.results} results with {CREDITS} credits and {len(state.returns)} returned since reset")
    env.stop_traffic()
    for state in env.port:
        state.credit_rate = 1.0
    await at_rest(env)
    await finish(env, counters=True)


async def reset_mid_merge(dut):
    env = await start(dut, "reset")
    generator = random.Random(SEEDS["reset"] + 2)
    routes, plans = small_table("reset", sizes=(16, 8))
    env.all_ports(plan_source(generator, plans))
    for key, nh in routes.items():
        while len(env.outstanding) >= 4:
            await env.cycles(1)
        await env.send(add(*key, nh), expect=DECIDED, wait=False)
    await env.drain_commands()
    occupancy = await env.occupancy()
    if not occupancy:
        env.error("the delta buffer was empty before the reset, so no merge was in progress")
    await env.cycles(generator.randrange(0, 300))
    await env.reset(cycles=4)
    await check_reset_values(env, (reg.DELTA_OCC, reg.MERGES, reg.vrf_routes(0), reg.vrf_routes(1)))
    await at_rest(env)
    await load(env, dict(list(routes.items())[:10]))
    await env.cycles(1000)
    await at_rest(env)
    await finish(env, counters=True)


async def reset_first_cycle(dut):
    """Requests, a command and an APB access from the first cycle that the core is out of reset."""
    generator = random.Random(SEEDS["reset"] + 1)
    env = Lpm6Env(dut, SEEDS["reset"] + 1)
    env.check_init_time = True
    env.all_ports(lambda: (generator.randrange(2), generator.getrandbits(128)))
    await env.start(wait_ready=False)
    first = await env.send(add(0, 0, 0, 150), expect=OK_ONLY, wait=False)
    await check_reset_values(env, (reg.ID, reg.VRF_ENABLE))
    await env.wait_ready()
    await env.wait_status(first.command.seq)
    for port, state in enumerate(env.port):
        if not state.transfer_at_ready:
            env.error(f"port {port}: the request offered when ready rose did not transfer in that cycle")
    for round_index in range(2):
        await env.cycles(generator.randrange(50, 300))
        await env.reset(cycles=2 + round_index, wait_ready=False)
        record = await env.send(add(1, *net("2001:db8::/32"), 151), expect=OK_ONLY, wait=False)
        await env.read(reg.ID)
        access = env.apb_accesses[-1][0]
        if access - env.reset_release > 6:
            env.error(f"the first APB read completed {access - env.reset_release} cycles after reset ended")
        await env.wait_ready()
        await env.wait_status(record.command.seq)
        if record.start != env.cmd_first_ready:
            env.error(f"command offered before ready started in {record.start}, cmd_tready rose in {env.cmd_first_ready}")
        for port, state in enumerate(env.port):
            if not state.transfer_at_ready:
                env.error(f"port {port}: the request offered when ready rose did not transfer in that cycle")
    await env.cycles(200)
    await finish(env)


async def reset_status_held(dut):
    """Statuses held until cmd_tready falls, a reset while decided ones wait, then reads started in reset."""
    env = await start(dut, "reset")
    generator = random.Random(SEEDS["reset"] + 3)
    site = net("2001:db8:6::/48")[1]
    keys = [(0, 48, site), (1, 64, site | 1 << 64), (1, 64, site | 2 << 64)]
    await load(env, {keys[0]: 160})
    env.all_ports(address_source(generator, probe_addresses(generator, keys)), valid_rate=0.3)

    # Immediate answers fill their queue, so the next command waits for cmd_tready
    env.sts.pause = True
    for _ in range(STALL_MALFORMED):
        await env.send(Command(0, 0, 64, site, 1), expect=(CODE_MALFORMED,), fallback=False, wait=False)
    await env.cycles(100)
    env.sts.pause = False
    await env.drain_commands()

    # Decided adds whose statuses never transfer never commit
    env.sts.pause = True
    for index in range(3):
        await env.send(add(1, 64, site | (index + 1) << 64, 161 + index), expect=DECIDED, wait=False)
    await env.cycles(100)
    await env.reset(cycles=3)
    env.sts.pause = False
    await env.send(add(1, 64, site | 2 << 64, 170), expect=OK_ONLY)

    for cycles in (4, 7):
        reset = cocotb.start_soon(env.reset(cycles=cycles, wait_ready=False))
        await RisingEdge(dut.clk)
        value = await env.apb.read(reg.ID)
        if value != env.map[reg.ID].reset:
            env.error(f"ID read across reset returned 0x{value:x}")
        await reset
        await env.wait_ready()
        await check_reset_values(env, (reg.VRF_ENABLE, reg.DELTA_OCC))
        await env.send(add(0, 48, site, 171 + cycles), expect=OK_ONLY)
    await env.cycles(LATENCY + SETTLE)
    await finish(env)


# -----------------------------------------------------------------------------
# 8. Measured figures
# -----------------------------------------------------------------------------


def shares(env, begin, end):
    return [sum(1 for accept in state.accepts if begin <= accept < end) for state in env.port]


async def accepted_shares(env, begin, end):
    """Accepts of every port in [begin, end), counted once their results are back.

    The monitor records an accept only when its result returns, so the last
    L cycles of a window are missing until then.
    """
    await env.cycles(LATENCY + 10)
    return shares(env, begin, end)


def max_wait(env, port, begin, end):
    state = env.port[port]
    waits = [wait for wait, accept in zip(state.waits, state.accepts) if begin <= accept < end]
    return max(waits) if waits else None


async def lookup_share(dut, window=4000):
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"])
    routes, plans = small_table("targets", sizes=(8, 8))
    await load(env, routes)
    env.all_ports(plan_source(generator, plans))
    picker = Churn("targets", plans, add=0.7, modify=0.1)
    await env.cycles(200)
    begin = env.cycle
    occupancy = []
    sent = 0
    while env.cycle - begin < window:
        if len(env.outstanding) < 4:
            kind, key, nh = picker.pick(set(env.table.active()))
            await env.send(add(*key, nh) if kind == "set" else delete(*key), expect=DECIDED, wait=False)
            sent += 1
        if len(occupancy) < (env.cycle - begin) // 500:
            occupancy.append(await env.occupancy())
        await env.cycles(4)
    end = env.cycle
    await env.drain_commands()
    await env.drain_lookups()
    share = sum(shares(env, begin, end)) / (end - begin)
    env.figure("lookup share with every port saturated and %d updates: %.4f of the slots, DELTA_OCC %s", sent, share, occupancy)
    if not any(occupancy):
        env.error("the delta buffer was empty at every sample, so the merge engine had no work")
    if share < SHARE_LIMIT:
        env.error(f"lookups kept {share:.4f} of the slots with merges pending, under 7/8")
    peak = await env.read(reg.DELTA_PEAK) & 0x1FF
    if peak < max(occupancy, default=0):
        env.error(f"DELTA_PEAK reads {peak}, DELTA_OCC was seen at {max(occupancy)}")
    await at_rest(env)
    await finish(env)


async def share_setting(dut, window=3000, share=4):
    """A lower MERGE_SHARE lets the merge engine take more slots, and lookups still keep (N-1)/N."""
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 4)
    routes, plans = small_table("targets", sizes=(8, 8))
    await load(env, routes)
    await env.write(reg.MERGE_SHARE, share)
    env.all_ports(plan_source(generator, plans))
    picker = Churn("targets", plans, add=0.7, modify=0.1)
    begin = env.cycle
    while env.cycle - begin < window:
        if len(env.outstanding) < 4:
            kind, key, nh = picker.pick(set(env.table.active()))
            await env.send(add(*key, nh) if kind == "set" else delete(*key), expect=DECIDED, wait=False)
        await env.cycles(4)
    end = env.cycle
    await env.drain_commands()
    await env.drain_lookups()
    used = sum(shares(env, begin, end)) / (end - begin)
    env.figure("lookup share at MERGE_SHARE %d with updates pending: %.4f of the slots", share, used)
    if used < (share - 1) / share:
        env.error(f"lookups kept {used:.4f} of the slots at MERGE_SHARE {share}, under {(share - 1) / share:.4f}")
    await at_rest(env)
    await finish(env)


async def fairness(dut, window=3000):
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 1)
    source = lambda: (generator.randrange(2), generator.getrandbits(128))  # noqa: E731

    # Equal weights, all saturated
    env.all_ports(source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    counts = await accepted_shares(env, begin, end)
    for port in range(env.ports):
        share = counts[port] / max(1, sum(counts))
        wait = max_wait(env, port, begin, end)
        env.figure("saturated, equal weights: port %d gets %.4f of the lookups, longest wait %s cycles", port, share, wait)
        if share < 1 / env.ports - 0.01:
            env.error(f"saturated: port {port} gets {share:.4f} of the lookups with equal weights")
        if wait is not None and wait > WAIT_LIMIT:
            env.error(f"saturated: port {port} waited {wait} cycles at the arbiter")
    await env.drain_lookups()

    # Weights 1 to 4
    weights = [1, 2, 3, 4]
    for port, weight in enumerate(weights):
        await env.write(reg.port_weight(port), weight)
    env.all_ports(source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    counts = await accepted_shares(env, begin, env.cycle)
    for port, weight in enumerate(weights):
        share = counts[port] / max(1, sum(counts))
        expected = weight / sum(weights)
        env.figure("weights %s: port %d gets %.4f of the lookups, expected %.4f", weights, port, share, expected)
        if abs(share - expected) > 0.02:
            env.error(f"weights {weights}: port {port} gets {share:.4f} of the lookups, expected {expected:.4f}")
    await env.drain_lookups()
    for port in range(env.ports):
        await env.write(reg.port_weight(port), 1)

    # Port 0 at triple its share; the others ask a little over their quarter
    offered = [3.0 / env.ports if port == 0 else 1.1 / env.ports for port in range(env.ports)]
    for port in range(env.ports):
        env.traffic(port, source, valid_rate=offered[port])
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    counts = await accepted_shares(env, begin, end)
    env.figure("port 0 at triple its share gets %.4f of the slots", counts[0] / (end - begin))
    for port in range(1, env.ports):
        slots = counts[port] / (end - begin)
        wait = max_wait(env, port, begin, end)
        env.figure("port 0 at triple its share: port %d gets %.4f of the slots, longest wait %s cycles", port, slots, wait)
        if slots < 1 / env.ports - 0.01:
            env.error(f"port 0 at triple its share: port {port} gets {slots:.4f} of the slots, under a quarter")
        if wait is not None and wait > WAIT_LIMIT:
            env.error(f"port 0 at triple its share: port {port} waited {wait} cycles at the arbiter")
    await finish(env)


UPDATE_LENGTHS = (33, 48, 64, 96, 127, 128)


async def update_latency(dut):
    """Add and delete retire times of lengths 33 to 128 with every port saturated."""
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 2)
    routes, plans = small_table("targets", sizes=(16, 8))
    await load(env, routes)
    await env.wait_merged()
    env.all_ports(plan_source(generator, plans))
    await env.cycles(200)
    worst = 0
    for length in UPDATE_LENGTHS:
        prefix = plans[0].fresh(length)
        times = []
        for command in (add(0, length, prefix, 170), delete(0, length, prefix)):
            record = await env.send(command, expect=OK_ONLY)
            cycles = await retire_time(env, record)
            times.append(cycles)
            if cycles > UPDATE_LIMIT:
                env.error(f"{command} retired {cycles} cycles after its commit, over {UPDATE_LIMIT}")
        worst = max(worst, *times)
        env.figure("retire time /%d: add %d, delete %d cycles at full lookup load", length, *times)
    env.figure("retire time of lengths 33 to 128 at full lookup load: at most %d cycles", worst)
    await at_rest(env)
    await finish(env)


async def sustained_updates(dut, updates=6, period=4000):
    """One update every 4,000 cycles at full lookup load, none refused."""
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 3)
    routes, plans = small_table("targets", sizes=(12, 8))
    await load(env, routes)
    env.all_ports(plan_source(generator, plans))
    picker = Churn("targets", plans, add=0.6, modify=0.2)
    refused = 0
    for _ in range(updates):
        begin = env.cycle
        kind, key, nh = picker.pick(set(env.table.active()))
        record = await env.send(add(*key, nh) if kind == "set" else delete(*key), expect=OK_ONLY)
        refused += record.status.code != CODE_OK
        await env.cycles(max(0, period - (env.cycle - begin)))
    env.figure("sustained: %d updates one every %d cycles at full lookup load, %d refused", updates, period, refused)
    await at_rest(env)
    await finish(env)



# -----------------------------------------------------------------------------
# 9. Protocol model counterexamples
# -----------------------------------------------------------------------------

MC6_SITE    = net("2001:db8:1::/48")
MC6_FIRST   = net("2001:db8:1:100::/64")
MC6_SECOND  = net("2001:db8:1:200::/64")
MC6_SIBLING = net("2001:db8:2::/48")


def node_misses(generator, vrf, length, prefix, count=4):
    """Addresses on the path of a byte-aligned route's node whose leaf byte differs from the route's."""
    shift = 128 - length
    addresses = []
    for _ in range(count):
        leaf = ((prefix >> shift) + generator.randrange(1, 256)) & 0xFF
        upper = (prefix >> (shift + 8)) << (shift + 8)
        addresses.append((vrf, upper | leaf << shift | generator.getrandbits(shift)))
    return addresses


def node_probe(generator, vrf, routes):
    """Hits of every route and misses of its node's leaf."""
    addresses = []
    for length, prefix in routes:
        addresses += [(vrf, prefix), (vrf, below(generator, prefix, length, 128))]
        addresses += node_misses(generator, vrf, length, prefix)
    return addresses


def check_next_slot(env, commits, slots=2):
    """Some port accepted a lookup within slots cycles after every commit."""
    for cycle in commits:
        if not any(bisect.bisect_right(state.accepts, cycle + slots) > bisect.bisect_right(state.accepts, cycle) for state in env.port):
            env.error(f"no lookup accepted in the {slots} cycles after the commit in cycle {cycle}")


async def merged_run(env, generator, phases):
    """(command, addresses) one at a time, each merged before the next, every port looking up its addresses."""
    commits = []
    for command, addresses in phases:
        env.all_ports(address_source(generator, addresses))
        await env.cycles(generator.randrange(40, 120))
        commits += await send_all(env, [command])
        await env.wait_merged(poll=8)
        await env.cycles(generator.randrange(0, 150))
    await windows_covered(env, commits)
    check_next_slot(env, commits)
    return commits


async def mc6_collapse_cover(dut):
    """A node that collapses into its grandparent takes the /48 as its cover on the commit."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 20)
    addresses = node_probe(generator, 0, [MC6_SITE, MC6_FIRST, MC6_SECOND])
    addresses += [(0, ip(text)) for text in ("2001:db8:1:2ff::1", "2001:db8:1:201::1", "2001:db8:1:1ff::1", "2001:db8:1:300::1")]
    commands = [add(0, *MC6_SITE, 48), add(0, *MC6_FIRST, 64), add(0, *MC6_SECOND, 65), delete(0, *MC6_FIRST)]
    for index in range(2):
        commands += [add(0, *MC6_FIRST, 66 + index), delete(0, *MC6_FIRST)]
    commands += [delete(0, *MC6_SECOND), delete(0, *MC6_SITE)]
    await merged_run(env, generator, [(command, addresses) for command in commands])
    await at_rest(env)
    await finish(env)


async def mc6_new_node(dut, rounds=2):
    """A /48, a /64 under it and a /128 under that in an empty VRF, each looked up from its commit on."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 21)
    host = net("2001:db8:1:100::1/128")
    routes = [MC6_SITE, MC6_FIRST, host]
    phases = []
    for index in range(rounds):
        for position, (length, prefix) in enumerate(routes):
            phases.append((add(1, length, prefix, 80 + 10 * index + position), node_probe(generator, 1, [(length, prefix)])))
        everything = node_probe(generator, 1, routes)
        phases += [(delete(1, length, prefix), everything) for length, prefix in reversed(routes)]
    await merged_run(env, generator, phases)
    await at_rest(env)
    await finish(env)


async def mc6_cover_before_retire(dut, rounds=2):
    """A /48 added above a /64's node, looked up through its retirement with a new parent and with the same parent."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 22)
    addresses = node_probe(generator, 0, [MC6_FIRST, MC6_SIBLING])
    addresses += node_misses(generator, 0, *MC6_FIRST, count=8)
    addresses += [(0, ip(text)) for text in ("2001:db8:1:1ff::1", "2001:db8:1:101::1", "2001:db8:1:300::1")]

    # S gives the /64's node a new parent
    commands = [add(0, *MC6_FIRST, 64), add(0, *MC6_SITE, 48), delete(0, *MC6_SITE)]

    # The sibling /48 builds the parent first, so S only rewrites the cover
    commands += [add(0, *MC6_SIBLING, 47)]
    for index in range(rounds):
        commands += [add(0, *MC6_SITE, 49 + index), delete(0, *MC6_SITE)]
    commands += [delete(0, *MC6_SIBLING), delete(0, *MC6_FIRST)]
    await merged_run(env, generator, [(command, addresses) for command in commands])
    await at_rest(env)
    await finish(env)


async def mc6_reclaim(dut, rounds=20, gap=(50, 350)):
    """The same /64 and /128 added and deleted over and over, so replaced blocks are freed and taken again."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 23)
    subnet, host = net("2001:db8:5:100::/64"), net("2001:db8:5:100::1/128")
    addresses = node_probe(generator, 0, [subnet, host]) + [(0, ip("2001:db8:5:200::1"))]
    env.all_ports(address_source(generator, addresses))
    await env.cycles(200)
    commands = []
    for index in range(rounds):
        commands += [add(0, *subnet, 100 + index), add(0, *host, 200 + index), delete(0, *host), delete(0, *subnet)]
    commits = await send_all(env, commands, gap=gap)
    await env.wait_merged(poll=8)
    await windows_covered(env, commits)
    merges = await env.read(reg.MERGES)
    env.figure("reclaim: %d commits of one /64 and one /128, %d entries merged", len(commits), merges)
    if merges < rounds:
        env.error(f"only {merges} entries merged over {rounds} rounds, too few for blocks to be freed and reused")
    await at_rest(env)
    await finish(env)
