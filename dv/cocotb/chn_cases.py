# =============================================================================
# chn_cases.py : test bodies shared by the lpm4 and rpf2 builds
# =============================================================================

import random

from chn_env import (
    CREDITS,
    INIT_LIMIT,
    LATENCY,
    Env,
    TestFailure,
    add,
    delete,
    make_command,
)
from chn_model import (
    CODE_FULL,
    CODE_MALFORMED,
    CODE_OK,
    CODE_QUOTA,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    hold_pages,
    prefix_mask,
)
from chn_model import registers as reg
from chn_model.commands import NUM_POOLS, PAGE_WORDS
from chn_routes import SEEDS, Churn, Sites, enterprise_table, small_table

OK_ONLY    = (CODE_OK,)
DECIDED    = (CODE_OK, CODE_QUOTA, CODE_FULL)
MERGE_WAIT = 60000
SETTLE     = 200


async def start(dut, seed_name, **options):
    env = Env(dut, SEEDS[seed_name])
    await env.start(**options)
    return env


def random_source(env, generator, sites, vrfs=(0, 1)):
    """Lookup requests inside the route sites, with a few stray addresses."""

    def source():
        vrf = generator.choice(vrfs)
        address = sites[vrf].address()
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, sites[vrf].address(), generator.randrange(4))

    return source


def address_source(env, generator, addresses, vrfs=(0,), in_ports=(0,)):
    def source():
        vrf = generator.choice(vrfs)
        address = generator.choice(addresses)
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, generator.choice(addresses), generator.choice(in_ports))

    return source


def all_ports(env, source, valid_rate=1.0, credit_rate=1.0):
    for port in range(env.ports):
        env.traffic(port, source, valid_rate, credit_rate)


async def load(env, routes, expect=OK_ONLY, window=4, retry=True):
    """Send set commands for {(vrf, len, prefix): nh}, a few in flight at a time.

    Pending adds hold whole pages, so full is a legal answer while others are
    pending. With retry, an add refused full is sent again once the delta buffer
    has drained a little, and full is final only if it comes with the buffer
    empty. Returns the last record of every route, in the order given.
    """
    allowed = tuple(expect) + ((CODE_FULL,) if retry and CODE_FULL not in expect else ())
    last = {}
    pending = list(routes.items())
    while pending:
        records = []
        for (vrf, length, prefix), nh in pending:
            while len(env.outstanding) >= window:
                await env.cycles(1)
            records.append(await env.send(add(vrf, length, prefix, nh), expect=allowed, wait=False))
        await env.drain_commands()
        last.update((record.command.key, record) for record in records)
        refused = [record for record in records if record.status.code == CODE_FULL]
        if not retry or not refused:
            break
        env.full_retries += len(refused)
        pending = [(record.command.key, record.command.nh) for record in refused]
        if not await drain_some(env):
            continue

        # Each is now sent alone once the buffer is empty and reclaim is done, so full is final
        for key, nh in pending:
            await wait_merged(env)
            await env.cycles(SETTLE)
            record = await env.send(add(*key, nh), expect=allowed)
            last[key] = record
            if record.status.code == CODE_FULL and CODE_FULL not in expect:
                env.error(f"{record.command}: answered full with the delta buffer empty")
        break
    if env.full_retries:
        env.log.info("load: %d adds refused full and sent again so far", env.full_retries)
    return [last[key] for key in routes]


async def drain_some(env, limit=MERGE_WAIT):
    """Wait until DELTA_OCC has halved; True when the buffer is empty."""
    begin = env.cycle
    target = (await env.read(reg.DELTA_OCC) & 0x1FF) // 2
    while True:
        occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
        if occupancy <= target:
            return occupancy == 0
        if env.cycle - begin > limit:
            raise TestFailure(f"DELTA_OCC still {occupancy} after {limit} cycles")
        await env.cycles(20)


async def wait_merged(env, limit=MERGE_WAIT):
    """Poll DELTA_OCC until every entry has retired; returns the cycles taken."""
    begin = env.cycle
    while True:
        occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
        if occupancy == 0:
            return env.cycle - begin
        if env.cycle - begin > limit:
            raise TestFailure(f"DELTA_OCC still {occupancy} after {limit} cycles")
        await env.cycles(20)


async def check_pools(env, settle=1000):
    """Pool registers once every entry has retired: no charges, pages add up."""
    await env.cycles(settle)
    for pool in range(NUM_POOLS):
        size = env.map.pool_words[pool]
        free = await env.read(reg.pool_free(pool)) & 0x1FFFF
        live = await env.read(reg.pool_live(pool)) & 0x1FFFF
        charged = await env.read(reg.pool_charged(pool)) & 0x1FFFF
        used = 0
        for vrf in range(env.num_vrf):
            usage = await env.read(reg.pool_usage(vrf, pool))
            used += usage & 0xFFFF
            if usage >> 16:
                env.error(f"POOL_USAGE[{vrf}][{pool}] charges {usage >> 16} words with the delta buffer empty")
        if charged:
            env.error(f"POOL_CHARGED[{pool}] is {charged} with the delta buffer empty")
        if live > used:
            env.error(f"POOL_LIVE[{pool}] is {live}, above the {used} words the VRFs own")
        if free + used != size - reg.ROOT_PAGE_WORDS[pool]:
            env.error(f"POOL_FREE[{pool}] {free} and the {used} owned words do not add up to the pool of {size} words")
        env.log.info("pool %d: %d live, %d free of %d words", pool, live, free, size)


def table_sites(generator, routes, vrfs=(0, 1)):
    """Address generators around the prefixes of a table."""
    sites = {}
    for vrf in vrfs:
        site = Sites(generator, blocks=1)
        site.blocks = sorted({prefix & 0xFFFF0000 for (v, length, prefix) in routes if v == vrf and length >= 16})
        if not site.blocks:
            site.blocks = [generator.randrange(1 << 16) << 16]
        sites[vrf] = site
    return sites


def route_addresses(generator, routes, per_route=3):
    """Addresses in, at the edges of and just past each route."""
    addresses = []
    for (vrf, length, prefix) in routes:
        size = 1 << (32 - length)
        addresses += [prefix, prefix + size - 1, (prefix + size) & 0xFFFFFFFF, (prefix - 1) & 0xFFFFFFFF]
        addresses += [prefix + generator.randrange(size) for _ in range(per_route)]
    return addresses


# -----------------------------------------------------------------------------
# 1. Initialization and registers
# -----------------------------------------------------------------------------


async def init_and_registers(dut):
    generator = random.Random(SEEDS["registers"])
    env = Env(dut, SEEDS["registers"])
    env.check_init_time = True
    sites = {0: Sites(generator, blocks=2)}
    all_ports(env, random_source(env, generator, sites, vrfs=(0,)))
    await env_start_watch_status(env)
    await env.drain_lookups()

    # Lookups ran from the first ready cycle, so their counters are checked against the testbench count
    counted = [reg.lookups(port) for port in range(env.ports)] + [reg.hits(port) for port in range(env.ports)]
    for address, register in sorted(env.map.registers.items()):
        if register.reset is None or address in counted + [reg.RPF_FAIL]:
            continue
        value = await env.read(address)
        if value & register.mask != register.reset & register.mask:
            env.error(f"{register.name} resets to 0x{value:08x}, expected 0x{register.reset:08x}")
    status = await env.read(reg.STATUS)
    if status & 1 != 1:
        env.error(f"STATUS reads 0x{status:x} after the ports became ready")

    for address in env.map.unmapped_samples():
        await env.read(address, error=True)
        await env.write(address, generator.randrange(1 << 32), error=True)

    for address, register in sorted(env.map.registers.items()):
        if register.access != "RO":
            continue
        before = await env.read(address)
        await env.write(address, ~before & 0xFFFFFFFF, error=True)
        after = await env.read(address)
        if address not in (reg.POOL_FREE, reg.DELTA_OCC) and after != before and register.reset is not None:
            env.error(f"{register.name} changed from 0x{before:x} to 0x{after:x} on a refused write")

    await check_read_write(env, generator)
    await check_strobes(env)
    await check_counters(env, generator)
    env.check()


async def env_start_watch_status(env):
    """Start, then read STATUS during initialization and check it against ready."""
    await env.start(wait_ready=False)
    await env.cycles(1)
    readings = []
    while env.ready_cycle is None:
        value = await env.read(reg.STATUS)
        readings.append((env.apb_accesses[-1][0], value & 1))
        if env.cycle - env.reset_release > 20 * INIT_LIMIT:
            raise TestFailure("initialization did not finish")
    for _ in range(3):
        value = await env.read(reg.STATUS)
        readings.append((env.apb_accesses[-1][0], value & 1))
    for cycle, done in readings:
        if cycle < env.ready_cycle and done:
            env.error(f"STATUS[0] set in cycle {cycle} before the ports became ready in {env.ready_cycle}")
        if cycle > env.ready_cycle and not done:
            env.error(f"STATUS[0] clear in cycle {cycle} after the ports became ready in {env.ready_cycle}")
    env.log.info(
        "initialization: %d cycles from reset release, %d STATUS reads",
        env.ready_cycle - env.reset_release,
        len(readings),
    )


async def check_read_write(env, generator):
    for address, register in sorted(env.map.registers.items()):
        if register.access != "RW" or address in (reg.NH_PORT_DATA,):
            continue
        for _ in range(3):
            value = generator.randrange(1 << 32)
            if address == reg.MERGE_SHARE:
                value = (value & ~0x1F) | generator.randint(2, 31)
            if reg.PORT_WEIGHT <= address < reg.PORT_WEIGHT + 4 * env.ports:
                value = (value & ~0xFF) | generator.randint(1, 255)
            await env.write(address, value)
            seen = await env.read(address)
            if address == reg.DELTA_PEAK:
                continue
            if seen & register.mask != value & register.mask:
                env.error(f"{register.name} reads 0x{seen:08x} after writing 0x{value:08x}")
        if register.reset is not None and address != reg.DELTA_PEAK:
            await env.write(address, register.reset)

    for value in (0, 1):
        await env.write(reg.MERGE_SHARE, value, error=True)
    await env.write(reg.MERGE_SHARE, 0x20, error=True)
    seen = await env.read(reg.MERGE_SHARE)
    if seen & 0x1F != 8:
        env.error(f"MERGE_SHARE reads {seen & 0x1F} after refused writes")
    for port in range(env.ports):
        await env.write(reg.port_weight(port), 0, error=True)
        await env.write(reg.port_weight(port), 0x100, error=True)
        seen = await env.read(reg.port_weight(port))
        if seen & 0xFF != 1:
            env.error(f"PORT_WEIGHT[{port}] reads {seen & 0xFF} after refused writes")

    await env.write(reg.VRF_ENABLE, 0xFFFF)
    seen = await env.read(reg.VRF_ENABLE)
    if seen & 0xFFFF != env.map.vrf_bits:
        env.error(f"VRF_ENABLE reads 0x{seen:x} after writing 0xffff, absent VRF bits must read 0")


async def check_strobes(env):
    await env.write(reg.MERGE_SHARE, 0x00000011, strobe=0x1)
    await env.write(reg.MERGE_SHARE, 0x00000000, strobe=0x2)
    seen = await env.read(reg.MERGE_SHARE)
    if seen & 0x1F != 0x11:
        env.error(f"MERGE_SHARE reads 0x{seen:x} after a write with byte 0 unselected")
    await env.write(reg.MERGE_SHARE, 8)

    await env.write(reg.port_weight(0), 0x000000C3, strobe=0x1)
    await env.write(reg.port_weight(0), 0x0, strobe=0xE)
    seen = await env.read(reg.port_weight(0))
    if seen & 0xFF != 0xC3:
        env.error(f"PORT_WEIGHT[0] reads 0x{seen:x}, a write without byte 0 changed it")
    await env.write(reg.port_weight(0), 1)

    limit = reg.pool_limit(0, 2)
    await env.write(limit, 0x12345678)
    await env.write(limit, 0xAB00CD00, strobe=0b1010)
    seen = await env.read(limit)
    if seen != 0xAB34CD78:
        env.error(f"POOL_LIMIT[0][2] reads 0x{seen:08x} after a strobed write, expected 0xab34cd78")
    await env.write(limit, env.map[limit].reset)

    await env.write(reg.NH_PORT_ADDR, 0x3ABC, strobe=0x3)
    await env.write(reg.NH_PORT_ADDR, 0x1100, strobe=0x2)
    await env.write(reg.NH_PORT_ADDR, 0x0022, strobe=0x0)
    seen = await env.read(reg.NH_PORT_ADDR)
    if seen & 0x3FFF != 0x11BC:
        env.error(f"NH_PORT_ADDR reads 0x{seen:x} after strobed writes, expected 0x11bc")
    await env.write(reg.NH_PORT_ADDR, 0)


async def check_counters(env, generator):
    """Counters against events the testbench counted, then clearing writes."""
    routes, _ = small_table(vrfs=(0,), per_vrf=24)
    await load(env, routes)
    sites = table_sites(generator, routes, vrfs=(0,))
    all_ports(env, random_source(env, generator, sites, vrfs=(0,)), valid_rate=0.6)
    await env.cycles(600)
    await env.drain_lookups()
    bad = Command(opcode=7, vrf=0, length=8, prefix=0)
    await env.send(bad, expect=(CODE_MALFORMED,))
    await env.drain_commands()

    await check_counter_values(env)

    for port in range(env.ports):
        await env.write(reg.lookups(port), generator.randrange(1 << 32))
        await env.write(reg.hits(port), 0)
    for address in reg.STS_COUNTERS:
        await env.write(address, 0xFFFFFFFF)
    for address in [reg.lookups(port) for port in range(env.ports)] + list(reg.STS_COUNTERS):
        seen = await env.read(address)
        if seen != 0:
            env.error(f"{env.map.name(address)} reads {seen} after a clearing write")

    await env.write(reg.DELTA_PEAK, 0)
    occupancy = await env.read(reg.DELTA_OCC)
    peak = await env.read(reg.DELTA_PEAK)
    if peak & 0x1FF < occupancy & 0x1FF:
        env.error(f"DELTA_PEAK {peak} below DELTA_OCC {occupancy} after a write")


async def check_counter_values(env):
    for port, state in enumerate(env.port):
        lookups = await env.read(reg.lookups(port))
        hits = await env.read(reg.hits(port))
        if lookups != state.results:
            env.error(f"LOOKUPS[{port}] reads {lookups}, {state.results} requests were accepted")
        if hits != state.hits:
            env.error(f"HITS[{port}] reads {hits}, {state.hits} results had hit set")
    for code, address in enumerate(reg.STS_COUNTERS):
        seen = await env.read(address)
        if seen != env.status_counts[code]:
            env.error(f"{env.map.name(address)} reads {seen}, {env.status_counts[code]} such statuses transferred")
    if env.rpf:
        fails = await env.read(reg.RPF_FAIL)
        counted = sum(state.rpf_fails for state in env.port)
        if fails != counted:
            env.error(f"RPF_FAIL reads {fails}, {counted} results had rpf_pass clear")


# -----------------------------------------------------------------------------
# 2. Small table at full rate
# -----------------------------------------------------------------------------


async def small_table_full_rate(dut, cycles=3000):
    env = await start(dut, "small_table")
    routes, generator = small_table()
    await load(env, routes)
    sites = table_sites(generator, routes)
    addresses = route_addresses(generator, routes, per_route=2)

    def source():
        vrf = generator.randrange(2)
        address = generator.choice(addresses) if generator.random() < 0.5 else sites[vrf].address()
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, generator.choice(addresses), generator.randrange(4))

    all_ports(env, source)
    await env.cycles(cycles)
    merged = await wait_merged(env)
    env.log.info("table merged %d cycles after the last read of the load", merged)
    await check_pools(env)
    await env.cycles(cycles)
    await env.drain_lookups()

    low, high = env.latency_summary()
    results = [state.results for state in env.port]
    env.log.info("results per port %s, transfer-to-result latency %s..%s", results, low, high)
    if min(results) == 0:
        env.error(f"a port returned no result: {results}")
    if low is not None and low < LATENCY:
        env.error(f"a result came {low} cycles after its transfer, under the latency {LATENCY}")
    await check_counter_values(env)
    env.check()


# -----------------------------------------------------------------------------
# 3. Random churn under full lookup load
# -----------------------------------------------------------------------------


async def churn(dut, commands=300, base_routes=60, window=6, ready_rate=0.7):
    env = await start(dut, "churn")
    generator = random.Random(SEEDS["churn_lookups"])
    churner = Churn("churn", vrfs=(0, 1))
    base = {}
    for vrf in (0, 1):
        table, _ = enterprise_table("churn", vrf, base_routes, generator=churner.generator)
        base.update(table)
    churner.sites = {vrf: table_sites(generator, base, vrfs=(vrf,))[vrf] for vrf in (0, 1)}
    await load(env, base, expect=DECIDED)

    def source():
        vrf = generator.randrange(2)
        address = churner.address(vrf)
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, churner.address(vrf), generator.randrange(4))

    all_ports(env, source, valid_rate=0.9, credit_rate=0.7)
    env.set_status_backpressure(ready_rate)
    env.set_command_gaps(0.5)
    counts = {"set": 0, "delete": 0}
    for _ in range(commands):
        while len(env.outstanding) >= window:
            await env.cycles(1)
        live = set(env.table.active())
        kind, key, nh = churner.pick(live)
        vrf, length, prefix = key
        if kind == "set":
            opcode = OP_ADD if key not in live or generator.random() < 0.5 else OP_MODIFY
            command = make_command(opcode, vrf, length, prefix, nh)
        else:
            command = delete(vrf, length, prefix)
        counts[kind] += 1
        await env.send(command, expect=DECIDED, wait=False)
        await env.cycles(generator.randrange(0, 30))
    await env.drain_commands()
    env.set_status_backpressure(1.0)
    await env.cycles(500)
    await wait_merged(env)
    await check_pools(env)
    await env.cycles(500)
    await env.drain_lookups()

    env.log.info(
        "churn: %d sets, %d deletes, statuses ok %d quota %d full %d, %d results checked",
        counts["set"],
        counts["delete"],
        env.status_counts[CODE_OK],
        env.status_counts[CODE_QUOTA],
        env.status_counts[CODE_FULL],
        sum(state.results for state in env.port),
    )
    env.check()


# -----------------------------------------------------------------------------
# 4. Command errors, full queue and quota
# -----------------------------------------------------------------------------


async def command_errors(dut):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"])
    base = {(0, 8, 0x0A000000): 100, (0, 16, 0x0A010000): 101, (0, 24, 0x0A010200): 102, (1, 0, 0): 103}
    await load(env, base)
    addresses = route_addresses(generator, [(0, 8, 0x0A000000), (0, 24, 0x0A010200), (0, 32, 0x0A010203)])
    all_ports(env, address_source(env, generator, addresses, vrfs=(0, 1)), valid_rate=0.5)

    malformed = [
        Command(opcode=0, vrf=0, length=24, prefix=0x0A010300, nh=1),
        Command(opcode=4, vrf=0, length=24, prefix=0x0A010300, nh=1),
        Command(opcode=15, vrf=0, length=24, prefix=0x0A010300, nh=1),
        Command(opcode=OP_ADD, vrf=0, length=33, prefix=0x0A010300, nh=1),
        Command(opcode=OP_ADD, vrf=0, length=63, prefix=0, nh=1),
        Command(opcode=OP_ADD, vrf=0, length=24, prefix=0x0A010301, nh=1),
        Command(opcode=OP_ADD, vrf=0, length=0, prefix=0x80000000, nh=1),
        Command(opcode=OP_MODIFY, vrf=0, length=31, prefix=0x0A010201, nh=1),
        Command(opcode=OP_ADD, vrf=2, length=24, prefix=0x0A010300, nh=1),
        Command(opcode=OP_ADD, vrf=15, length=24, prefix=0x0A010300, nh=1),
        Command(opcode=OP_DELETE, vrf=0, length=24, prefix=0x0A010200, fb_valid=1, fb_len=24, fb_nh=101),
        Command(opcode=OP_DELETE, vrf=0, length=24, prefix=0x0A010200, fb_valid=1, fb_len=30, fb_nh=101),
        Command(opcode=OP_DELETE, vrf=1, length=0, prefix=0, fb_valid=1, fb_len=0, fb_nh=5),
        Command(opcode=OP_DELETE, vrf=3, length=8, prefix=0x0A000000),
    ]
    for command in malformed:
        await env.send(command, expect=(CODE_MALFORMED,), fallback=False)

    for beats in (2, 3):
        await env.send(add(0, 24, 0x0A010300, 7), expect=(CODE_MALFORMED,), beats=beats)

    await env.write(reg.VRF_ENABLE, 0x1)
    await env.send(add(1, 24, 0x0A010300, 7), expect=(CODE_MALFORMED,))
    await env.write(reg.VRF_ENABLE, 0x3)

    reserved = add(0, 20, 0x0A020000, 9)
    reserved.reserved = generator.getrandbits(128)
    await env.send(reserved, expect=OK_ONLY)
    await env.send(delete(0, 20, 0x0A020000), expect=OK_ONLY)

    await queue_full(env)
    await quota(env)

    await env.cycles(200)
    await env.drain_lookups()
    env.check()


async def queue_full(env):
    """Hold status back so that one VRF queue fills, then release it."""
    env.sts.pause = True
    records = []
    for index in range(7):
        records.append(await env.send(add(0, 28, 0x0B000000 | index << 4, 200 + index), wait=False))
    await env.cycles(300)
    transferred = [record.transfer >= 0 for record in records]
    env.sts.pause = False
    await env.drain_commands()
    first_status = min(record.status_cycle for record in records)
    env.log.info("queue full: transfers during the stall %s", transferred)
    for index, record in enumerate(records):
        code = record.status.code
        in_queue = record.transfer >= 0 and record.transfer < first_status
        if index < 5 and code != CODE_OK:
            env.error(f"queue full: command {index} answered {record.status.name}, expected ok")
        if index >= 5 and in_queue and code != CODE_FULL:
            env.error(f"queue full: command {index} arrived with 4 queued and answered {record.status.name}")
        if index >= 5 and not in_queue:
            env.log.info("queue full: command %d was held at the stream until cycle %d", index, record.transfer)
    for index in range(7):
        await env.send(delete(0, 28, 0x0B000000 | index << 4), expect=OK_ONLY)


async def quota(env):
    """VRF 1 with every maximum at 0: adds refused for quota, deletes still ok."""
    await env.send(add(1, 24, 0x0A010500, 304), expect=OK_ONLY)
    await wait_merged(env)
    limits = [reg.pool_limit(1, pool) for pool in range(NUM_POOLS)]
    for address in limits:
        await env.write(address, 0x00000000)
    for length, prefix in ((8, 0x0C000000), (16, 0x0A050000), (24, 0x0A010600), (32, 0x0A010203), (3, 0x20000000)):
        await env.send(add(1, length, prefix, 300), expect=(CODE_QUOTA,))
        await env.send(make_command(OP_MODIFY, 1, length, prefix, 301), expect=(CODE_QUOTA,))
    await env.send(make_command(OP_MODIFY, 1, 24, 0x0A010500, 302), expect=(CODE_QUOTA,))
    # The default route charges nothing, but the VRF may already use words above a maximum of 0
    await env.send(make_command(OP_MODIFY, 1, 0, 0, 303), expect=(CODE_OK, CODE_QUOTA))
    await env.send(delete(1, 24, 0x0A010500), expect=OK_ONLY)
    await env.send(delete(1, 0, 0), expect=OK_ONLY)
    await env.send(add(0, 24, 0x0A010600, 305), expect=OK_ONLY)
    for address in limits:
        await env.write(address, env.map[address].reset)
    await env.send(add(1, 24, 0x0A010600, 306), expect=OK_ONLY)
    await env.send(add(1, 0, 0, 307), expect=OK_ONLY)


# -----------------------------------------------------------------------------
# 5. Corner cases
# -----------------------------------------------------------------------------


def windows_covered(env, commits, half=15):
    """Every port saw accepts on both sides of every commit cycle."""
    for cycle in commits:
        for port, state in enumerate(env.port):
            before = any(cycle - half <= accept <= cycle for accept in state.accepts)
            after = any(cycle < accept <= cycle + half for accept in state.accepts)
            if not (before and after):
                env.error(f"port {port}: no lookups accepted around the commit in cycle {cycle}")


async def default_route_under_load(dut, rounds=6):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 1)
    await load(env, {(0, 24, 0x0A010200): 11, (0, 16, 0xC0A80000): 12})

    def source():
        address = generator.randrange(1 << 32)
        if not env.rpf:
            return (0, address)
        return (0, address, generator.randrange(1 << 32), 0)

    all_ports(env, source)
    await env.cycles(100)
    commits = []
    for round_index in range(rounds):
        for command in (add(0, 0, 0, 20 + round_index), make_command(OP_MODIFY, 0, 0, 0, 40 + round_index)):
            record = await env.send(command, expect=OK_ONLY)
            commits.append(record.status_cycle)
            await env.cycles(generator.randrange(40, 400))
        record = await env.send(delete(0, 0, 0), expect=OK_ONLY)
        commits.append(record.status_cycle)
        await env.cycles(generator.randrange(40, 400))

    # Every lookup hits the default route while VRF 0 is enabled and misses while it is not
    await env.send(add(0, 0, 0, 77), expect=OK_ONLY)
    await env.cycles(100)
    for _ in range(3):
        await env.write(reg.VRF_ENABLE, 0x2)
        await env.cycles(generator.randrange(20, 60))
        await env.write(reg.VRF_ENABLE, 0x3)
        await env.cycles(generator.randrange(20, 60))
    await env.cycles(100)
    await env.drain_lookups()
    windows_covered(env, commits)
    env.log.info("default route: %d commits under load, all windows checked", len(commits))
    env.check()


async def host_churn_under_slash8(dut, rounds=40):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 2)
    await load(env, {(0, 8, 0x0A000000): 50})
    host = 0x0A0B0C0D
    addresses = [host, host - 1, host + 1, host ^ 0x100, 0x0A000000, 0x0B000000]
    all_ports(env, address_source(env, generator, addresses))
    await env.cycles(50)
    commits = []
    for round_index in range(rounds):
        record = await env.send(add(0, 32, host, 60 + round_index), expect=OK_ONLY)
        commits.append(record.status_cycle)
        await env.cycles(generator.randrange(0, 200))
        record = await env.send(delete(0, 32, host), expect=OK_ONLY)
        commits.append(record.status_cycle)
        await env.cycles(generator.randrange(0, 200))
    await wait_merged(env)
    await env.cycles(100)
    await env.drain_lookups()
    windows_covered(env, commits)
    env.check()


async def delete_with_specifics(dut):
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 3)
    routes = {
        (0, 16, 0x0A140000): 70,
        (0, 20, 0x0A141000): 71,
        (0, 24, 0x0A140500): 72,
        (0, 24, 0x0A14FF00): 73,
        (0, 28, 0x0A140510): 74,
        (0, 32, 0x0A140511): 75,
        (0, 12, 0x0A100000): 76,
    }
    await load(env, routes)
    all_ports(env, address_source(env, generator, route_addresses(generator, routes, per_route=4)))
    await wait_merged(env)
    await env.send(delete(0, 16, 0x0A140000), expect=OK_ONLY)
    await env.cycles(300)
    await wait_merged(env)
    await env.send(delete(0, 12, 0x0A100000), expect=OK_ONLY)
    await env.send(delete(0, 28, 0x0A140510), expect=OK_ONLY)
    await env.cycles(300)
    await wait_merged(env)
    await env.send(add(0, 16, 0x0A140000, 77), expect=OK_ONLY)
    await wait_merged(env)
    await env.cycles(300)
    await env.drain_lookups()
    env.check()


async def siblings(dut):
    """Equal-next-hop siblings, one deleted, at level 2 and level 3."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 4)
    pairs = (
        ((0, 17, 0x0A010000), (0, 17, 0x0A018000)),
        ((0, 25, 0x0A020300), (0, 25, 0x0A020380)),
    )
    routes = {key: 90 for pair in pairs for key in pair}
    addresses = route_addresses(generator, routes, per_route=6)
    all_ports(env, address_source(env, generator, addresses))
    for pair in pairs:
        await load(env, {key: 90 for key in pair})
        await wait_merged(env)
        await env.cycles(200)
        await env.send(delete(*pair[0]), expect=OK_ONLY)
        await env.cycles(200)
        await wait_merged(env)
        await env.cycles(200)
        await env.send(add(*pair[0], 90), expect=OK_ONLY)
        await wait_merged(env)
        await env.send(delete(*pair[1]), expect=OK_ONLY)
        await wait_merged(env)
        await env.cycles(200)
    await env.drain_lookups()
    env.check()


async def modify_pending(dut, hold=1500):
    """Overwrite a pending entry while the status is held back."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 5)
    keys = ((0, 24, 0x0A030400), (0, 0, 0))
    addresses = route_addresses(generator, [keys[0]], per_route=4) + [0x01020304, 0xFFFFFFFF]
    all_ports(env, address_source(env, generator, addresses))
    for key in keys:
        await env.send(add(*key, 110), expect=OK_ONLY)
        env.sts.pause = True
        record = await env.send(make_command(OP_MODIFY, *key, 111), expect=OK_ONLY, wait=False)
        await env.cycles(hold)
        env.sts.pause = False
        await env.wait_status(record.command.seq)
        await env.cycles(100)
        await wait_merged(env)
        await env.cycles(200)
        env.sts.pause = True
        record = await env.send(make_command(OP_MODIFY, *key, 112), expect=OK_ONLY, wait=False)
        await env.cycles(hold)
        env.sts.pause = False
        await env.wait_status(record.command.seq)
        await wait_merged(env)
        await env.cycles(200)
    await env.drain_lookups()
    env.check()


async def covering_change(dut):
    """A covering route modified and deleted while a delete inside it is pending."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 6)
    routes = {(0, 8, 0x0A000000): 120, (0, 16, 0x0A060000): 121, (0, 24, 0x0A060700): 122}
    filler, _ = enterprise_table("corners", 0, 40, generator=random.Random(SEEDS["corners"] + 7))
    await load(env, routes)
    await wait_merged(env)
    addresses = route_addresses(generator, routes, per_route=6)
    all_ports(env, address_source(env, generator, addresses))
    await load(env, {key: nh for key, nh in filler.items() if key not in routes}, expect=DECIDED)
    await env.send(delete(0, 24, 0x0A060700), expect=OK_ONLY)
    await env.send(make_command(OP_MODIFY, 0, 16, 0x0A060000, 123), expect=OK_ONLY)
    await env.cycles(generator.randrange(10, 50))
    await env.send(delete(0, 16, 0x0A060000), expect=OK_ONLY)
    await env.cycles(generator.randrange(10, 50))
    await env.send(make_command(OP_MODIFY, 0, 8, 0x0A000000, 124), expect=OK_ONLY)
    await env.send(add(0, 20, 0x0A060000, 125), expect=OK_ONLY)
    await wait_merged(env)
    await env.cycles(300)
    await env.drain_lookups()
    env.check()


async def quota_while_other_updates(dut, commands=100, other_every=5):
    """One VRF runs into its LF2 maximum while the other keeps updating."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 8)
    await env.write(reg.pool_limit(0, 2), 96 << 16)
    sites = {vrf: Sites(generator, blocks=2) for vrf in (0, 1)}
    all_ports(env, random_source(env, generator, sites), valid_rate=1.0)
    records = []
    for index in range(commands):
        vrf = 1 if index % other_every == 0 else 0
        length = generator.choice((24, 24, 20, 28))
        prefix = sites[vrf].prefix(length)
        expect = DECIDED if vrf == 0 else OK_ONLY
        while len(env.outstanding) >= 4:
            await env.cycles(1)
        records.append(await env.send(add(vrf, length, prefix, 130 + index), expect=expect, wait=False))
        await env.cycles(generator.randrange(0, 20))
    await env.drain_commands()
    refused = {0: 0, 1: 0}
    for record in records:
        if record.status.code != CODE_OK:
            refused[record.command.vrf] += 1
    await wait_merged(env)
    usage = await env.read(reg.pool_usage(0, 2))
    if usage & 0xFFFF > 96:
        env.error(f"VRF 0 uses {usage & 0xFFFF} LF2 words, above its maximum 96")
    if refused[0] == 0:
        env.error("VRF 0 never reached its LF2 maximum of 96 words")
    await env.cycles(300)
    await env.drain_lookups()
    env.log.info("quota: VRF 0 refused %d, VRF 1 refused %d", refused[0], refused[1])
    env.check()


async def delete_during_merge(dut):
    """A /16 over several chunks added near the VRF maximum and deleted during its merge."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 9)
    base = 0x0A700000
    specifics = {(0, 24, base | (index * 37 % 256) << 8): 180 + index for index in range(6)}
    specifics.update({(0, 28, base | (index * 37 % 256) << 8 | 0x40): 190 + index for index in range(3)})
    await load(env, specifics)
    await wait_merged(env)
    addresses = route_addresses(generator, list(specifics) + [(0, 16, base)], per_route=3)
    all_ports(env, address_source(env, generator, addresses))
    for pool in range(NUM_POOLS):
        usage = await env.read(reg.pool_usage(0, pool)) & 0xFFFF
        room = hold_pages(16)[pool] * PAGE_WORDS[pool]
        await env.write(reg.pool_limit(0, pool), (usage + room) << 16)
    for _ in range(3):
        record = await env.send(add(0, 16, base, 199), expect=DECIDED)
        await env.cycles(generator.randrange(0, 60))
        await env.send(delete(0, 16, base), expect=OK_ONLY)
        await wait_merged(env)
        await env.cycles(300)
        env.log.info("/16 add near the maximum answered %s, then deleted", record.status.name)
    await env.drain_lookups()
    env.check()


async def pool_fill_and_drain(dut, fill_words=160, settle=1000):
    """Fill LF3 through VRF 0 against its maximum, then against VRF 1's minimum, and delete."""
    env = await start(dut, "corners")
    generator = random.Random(SEEDS["corners"] + 10)
    sites = {0: Sites(generator, blocks=2), 1: Sites(generator, blocks=1)}
    all_ports(env, random_source(env, generator, sites), valid_rate=0.8)
    lf3 = 4
    size = env.map.pool_words[lf3]
    phases = (
        ("VRF 0 maximum", [(reg.pool_limit(0, lf3), fill_words << 16)], (CODE_OK, CODE_QUOTA)),
        ("VRF 1 minimum", [(reg.pool_limit(1, lf3), (size << 16) | (size - fill_words))], (CODE_OK, CODE_FULL)),
    )
    for name, limits, codes in phases:
        for address, value in limits:
            await env.write(address, value)
        placed = []
        refusals = 0
        for index in range(40):
            key = (0, 28, sites[0].prefix(28))
            record = await env.send(add(*key, 400 + index), expect=codes)
            if record.status.code == CODE_OK:
                placed.append(key)
            else:
                refusals += 1
                await wait_merged(env)
                if refusals >= 3:
                    break
        if not refusals:
            env.error(f"{name}: 40 adds placed without reaching the limit of {fill_words} LF3 words")
        await env.send(add(1, 28, sites[1].prefix(28), 450), expect=OK_ONLY)
        for key in placed:
            await env.send(delete(*key), expect=OK_ONLY)
        await wait_merged(env)
        await env.cycles(settle)
        usage = await env.read(reg.pool_usage(0, lf3))
        if usage & 0xFFFF:
            env.error(f"{name}: VRF 0 still uses {usage & 0xFFFF} LF3 words after deleting every route")
        record = await env.send(add(0, 28, sites[0].prefix(28), 460), expect=OK_ONLY)
        env.log.info("%s: %d adds placed, %d refused, memory returned", name, len(placed), refusals)
        for address, value in limits:
            await env.write(address, env.map[address].reset)
        await env.send(delete(*record.command.key), expect=OK_ONLY)
        await wait_merged(env)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 6. Reset in mid-traffic
# -----------------------------------------------------------------------------


async def reset_mid_traffic(dut):
    env = await start(dut, "reset")
    env.check_init_time = True
    generator = random.Random(SEEDS["reset"])
    routes, _ = small_table("reset", vrfs=(0, 1), per_vrf=24)
    await load(env, routes)
    sites = table_sites(generator, routes)
    all_ports(env, random_source(env, generator, sites), valid_rate=1.0, credit_rate=0.8)
    await env.write(reg.MERGE_SHARE, 3)
    await env.write(reg.VRF_ENABLE, 0x1)
    await env.write(reg.pool_limit(1, 2), 0x00100200)
    churner = Churn("reset", vrfs=(0,))
    for _ in range(8):
        kind, key, nh = churner.pick(set(env.table.active(vrf=0)))
        await env.send(add(*key, nh or 141), expect=DECIDED, wait=False)
    await env.cycles(generator.randrange(5, 40))

    await env.reset(cycles=3)
    for address in (reg.MERGE_SHARE, reg.VRF_ENABLE, reg.DELTA_OCC, reg.STS_OK, reg.pool_limit(1, 2)):
        seen = await env.read(address)
        expected = env.map[address].reset
        if seen != expected:
            env.error(f"{env.map.name(address)} reads 0x{seen:x} after reset, expected 0x{expected:x}")
    await env.cycles(200)

    await env.send(add(0, 8, 0x0A000000, 140), expect=OK_ONLY)
    await env.cycles(200)

    await env.drain_lookups()
    for state in env.port:
        state.credit_rate = 0.0
    all_ports(env, random_source(env, generator, sites), valid_rate=1.0, credit_rate=0.0)
    await env.cycles(400)
    for port, state in enumerate(env.port):
        if state.results != CREDITS + len(state.returns):
            env.error(f"port {port}: {state.results} results with {CREDITS} credits and none returned since reset")
    env.stop_traffic()
    for state in env.port:
        state.credit_rate = 1.0
    await env.drain_lookups()
    await check_counter_values(env)
    env.check()


async def reset_first_cycle(dut):
    """Requests and a command offered from the first cycle that ready is high."""
    generator = random.Random(SEEDS["reset"] + 1)
    env = Env(dut, SEEDS["reset"] + 1)
    env.check_init_time = True
    sites = {vrf: Sites(generator, blocks=2) for vrf in (0, 1)}
    all_ports(env, random_source(env, generator, sites))
    await env.start(wait_ready=False)
    first = await env.send(add(0, 0, 0, 150), expect=OK_ONLY, wait=False)
    await env.wait_ready()
    await env.cycles(100)
    await env.wait_status(first.command.seq)
    for port, state in enumerate(env.port):
        if not state.transfer_at_ready:
            env.error(f"port {port}: the request offered when ready rose did not transfer in that cycle")
    for round_index in range(2):
        await env.cycles(generator.randrange(50, 300))
        await env.reset(cycles=2 + round_index, wait_ready=False)
        record = await env.send(add(1, 16, 0x0A0A0000, 151), expect=OK_ONLY, wait=False)
        await env.wait_ready()
        await env.wait_status(record.command.seq)
        if record.transfer != env.ready_cycle:
            env.error(f"command offered before ready transferred in {record.transfer}, ready rose in {env.ready_cycle}")
        for port, state in enumerate(env.port):
            if not state.transfer_at_ready:
                env.error(f"port {port}: the request offered when ready rose did not transfer in that cycle")
    await env.cycles(200)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 7. Targets
# -----------------------------------------------------------------------------


def shares(env, begin, end):
    counts = []
    for state in env.port:
        counts.append(sum(1 for accept in state.accepts if begin <= accept < end))
    return counts


def max_wait(env, port, begin, end):
    waits = [wait for wait, accept in zip(env.port[port].waits, env.port[port].accepts) if begin <= accept < end]
    return max(waits) if waits else None


async def lookup_share(dut, window=4000):
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"])
    sites = {vrf: Sites(generator, blocks=3) for vrf in (0, 1)}
    all_ports(env, random_source(env, generator, sites))
    churner = Churn("targets", vrfs=(0, 1))
    churner.sites = sites
    await env.cycles(200)

    begin = env.cycle
    sent = 0
    occupancy = []
    while env.cycle - begin < window:
        if len(env.outstanding) < 4:
            kind, key, nh = churner.pick(set())
            await env.send(add(*key, nh or 142), expect=DECIDED, wait=False)
            sent += 1
        if len(occupancy) < (env.cycle - begin) // 500:
            occupancy.append(await env.read(reg.DELTA_OCC) & 0x1FF)
        await env.cycles(4)
    end = env.cycle
    await env.drain_commands()
    await env.drain_lookups()
    slots = (end - begin) * (0.5 if env.rpf else 1.0)
    used = sum(shares(env, begin, end))
    share = used / slots
    env.log.info(
        "lookup share with all ports saturated and %d updates: %.4f of slots (target 0.875), DELTA_OCC %s",
        sent,
        share,
        occupancy,
    )
    if not any(occupancy):
        env.error("the delta buffer was empty at every sample, so the merge engine had no work")
    peak = await env.read(reg.DELTA_PEAK) & 0x1FF
    if peak < max(occupancy, default=0):
        env.error(f"DELTA_PEAK reads {peak}, DELTA_OCC was seen at {max(occupancy)}")
    if share < 7 / 8:
        env.error(f"lookups kept {share:.4f} of the slots with merges pending, under 7/8")
    env.check()


async def fairness(dut, window=3000):
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 1)
    sites = {vrf: Sites(generator, blocks=3) for vrf in (0, 1)}
    source = random_source(env, generator, sites)
    pair = 2 if env.rpf else 1

    all_ports(env, source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = shares(env, begin, end)
    total = sum(counts)
    for port in range(env.ports):
        share = counts[port] / total
        wait = max_wait(env, port, begin, end)
        env.log.info("saturated: port %d gets %.4f of lookups, longest wait %s cycles", port, share, wait)
        if share < 1 / env.ports - 0.01:
            env.error(f"saturated: port {port} gets {share:.4f} of the lookups with equal weights")
        if wait is not None and wait > 8:
            env.error(f"saturated: port {port} waited {wait} cycles at the arbiter")

    weights = [1, 2, 3, 4][: env.ports] if not env.rpf else [1, 3]
    for port, weight in enumerate(weights):
        await env.write(reg.port_weight(port), weight)
    all_ports(env, source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = shares(env, begin, end)
    total = sum(counts)
    for port, weight in enumerate(weights):
        share = counts[port] / total
        expected = weight / sum(weights)
        env.log.info("weights %s: port %d gets %.4f of lookups, expected %.4f", weights, port, share, expected)
        if abs(share - expected) > 0.02:
            env.error(f"weights {weights}: port {port} gets {share:.4f} of the lookups, expected {expected:.4f}")
    for port in range(env.ports):
        await env.write(reg.port_weight(port), 1)

    # Other ports ask a little over their quarter so that a fair arbiter leaves them at or above it
    offered = [(3.0 if port == 0 else 1.1) / (env.ports * pair) for port in range(env.ports)]
    for port in range(env.ports):
        env.traffic(port, source, valid_rate=offered[port])
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = shares(env, begin, end)
    for port in range(1, env.ports):
        slots = counts[port] * pair / (end - begin)
        wait = max_wait(env, port, begin, end)
        env.log.info(
            "port 0 offering 3x: port %d gets %.4f of the slots (offered %.4f), longest wait %s cycles",
            port,
            slots,
            offered[port] * pair,
            wait,
        )
        if slots < 1 / env.ports - 0.01:
            env.error(f"port 0 offering 3x: port {port} gets {slots:.4f} of the slots, under a quarter")
        if wait is not None and wait > 8:
            env.error(f"port 0 offering 3x: port {port} waited {wait} cycles at the arbiter")
    env.check()


async def update_latency(dut, specifics=24, sustained=6, period=4000):
    env = await start(dut, "targets")
    generator = random.Random(SEEDS["targets"] + 2)
    base = 0x0A400000
    routes = {}
    for index in range(specifics):
        slash24 = base | (generator.randrange(256) << 8)
        routes[(0, 24, slash24)] = 160 + index
        routes[(0, 32, slash24 | generator.randrange(256))] = 200 + index
    await load(env, routes, expect=DECIDED, window=2)
    await wait_merged(env)
    sites = {0: Sites(generator, blocks=1), 1: Sites(generator, blocks=1)}
    sites[0].blocks = [base]
    all_ports(env, random_source(env, generator, sites))
    await env.cycles(200)

    for command in (add(0, 16, base, 170), delete(0, 16, base)):
        record = await env.send(command, expect=OK_ONLY)
        await wait_merged(env, limit=40000)
        retired = env.cycle - record.status_cycle
        env.log.info("update latency: %s retired %d cycles after its commit (target 16000)", command, retired)
        if retired > 16000:
            env.error(f"{command} retired {retired} cycles after its commit, over 16000")

    refused = 0
    for index in range(sustained):
        begin = env.cycle
        length = generator.randint(16, 24)
        prefix = (base | generator.randrange(1 << 16)) & prefix_mask(length)
        command = add(0, length, prefix, 180 + index) if index % 2 == 0 else delete(0, length, prefix)
        record = await env.send(command, expect=OK_ONLY)
        if record.status.code != CODE_OK:
            refused += 1
        await env.cycles(max(0, period - (env.cycle - begin)))
    await wait_merged(env)
    env.log.info("sustained: %d updates one every %d cycles, %d refused", sustained, period, refused)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 8. Unicast RPF
# -----------------------------------------------------------------------------


async def rpf_register_timing(env, generator, addresses, gap=150):
    """Every lookup tells the modes apart, so a write seen early or late fails one."""
    await env.drain_lookups()
    await env.write(reg.RPF_STRICT, 0x0)
    await env.write(reg.NH_PORT_ADDR, 303)
    await env.write(reg.NH_PORT_DATA, 0x100 | 1)
    source = 0x0A01014D
    in_port = [2]

    def directed():
        return (0, generator.choice(addresses), source, in_port[0])

    all_ports(env, directed)
    await env.cycles(gap)
    for strict in (0x1, 0x0, 0x1):
        await env.write(reg.RPF_STRICT, strict)
        env.log.info("RPF_STRICT set to 0x%x in cycle %d", strict, env.apb_accesses[-1][0])
        await env.cycles(gap)
    in_port[0] = 1
    await env.cycles(gap)
    for port in (3, 1, 3):
        await env.write(reg.NH_PORT_DATA, 0x100 | port)
        env.log.info(
            "next hop 303 given port %d in cycle %d after %d wait states",
            port,
            env.apb_accesses[-1][0],
            env.apb_last_waits,
        )
        await env.cycles(gap)
    await env.write(reg.NH_PORT_DATA, 0x000 | 1)
    await env.cycles(gap)
    await env.drain_lookups()


async def rpf_modes(dut, cycles=1500):
    env = await start(dut, "rpf")
    generator = random.Random(SEEDS["rpf"])
    routes = {
        (0, 0, 0): 300,
        (0, 8, 0x0A000000): 301,
        (0, 16, 0x0A010000): 302,
        (0, 24, 0x0A010100): 303,
        (0, 32, 0x0A010101): 304,
        (1, 0, 0): 310,
        (1, 12, 0xC0A00000): 311,
        (1, 24, 0xC0A80100): 312,
        (1, 28, 0xC0A80110): 313,
    }
    await load(env, routes)
    addresses = route_addresses(generator, routes, per_route=4) + [0x01010101, 0x7F000001]

    def source():
        vrf = generator.randrange(2)
        return (vrf, generator.choice(addresses), generator.choice(addresses), generator.randrange(6))

    all_ports(env, source)
    await env.cycles(300)
    for nh in (301, 302, 303, 304, 311, 312, 313):
        await env.write(reg.NH_PORT_ADDR, nh)
        await env.write(reg.NH_PORT_DATA, 0x100 | generator.randrange(6))
    await env.write(reg.NH_PORT_ADDR, 310)
    await env.write(reg.NH_PORT_DATA, 0x100 | 2)
    await env.cycles(cycles)
    await env.write(reg.RPF_STRICT, 0x2)
    await env.cycles(cycles)
    await env.write(reg.RPF_STRICT, 0x3)
    env.log.info("RPF_STRICT set to 0x3 in cycle %d", env.apb_accesses[-1][0])
    await env.cycles(cycles // 2)
    for nh in (302, 313):
        await env.write(reg.NH_PORT_ADDR, nh)
        await env.write(reg.NH_PORT_DATA, 0x000 | generator.randrange(6))
        env.log.info("next hop %d made invalid in cycle %d", nh, env.apb_accesses[-1][0])
    await env.cycles(cycles)

    await rpf_register_timing(env, generator, addresses)

    for nh in (301, 304, 313, 5000):
        await env.write(reg.NH_PORT_ADDR, nh)
        seen = await env.read(reg.NH_PORT_DATA)
        valid, port = env.nh_ports.at(nh)
        if (seen >> 8) & 1 != valid or (valid and seen & 0xFF != port):
            env.error(f"NH_PORT_DATA[{nh}] reads 0x{seen:x}, expected valid {valid} port {port}")
    await env.drain_lookups()
    await check_counter_values(env)

    await env.reset()
    await load(env, routes)
    await env.write(reg.RPF_STRICT, 0x3)
    all_ports(env, source)
    await env.cycles(cycles // 2)
    await env.drain_lookups()
    for nh in (301, 310):
        await env.write(reg.NH_PORT_ADDR, nh)
        seen = await env.read(reg.NH_PORT_DATA)
        if (seen >> 8) & 1:
            env.error(f"NH_PORT_DATA[{nh}] is valid after reset")
    passes = sum(state.results - state.rpf_fails for state in env.port)
    if passes:
        env.error(f"{passes} strict RPF passes with the next-hop-to-port table invalid after reset")
    env.check()

