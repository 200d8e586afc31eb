# =============================================================================
# chn_ecmp_cases.py : ECMP resolver test bodies
# =============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chn_ecmp_env import (
    CREDITS,
    INIT_LIMIT,
    LATENCY,
    LATENCY_LIMIT,
    PORT_QUEUE,
    QUEUE_DEPTH,
    READY_AFTER,
    RESET_DELAY,
    EcmpEnv,
)
from chn_ecmp_model import (
    CODE_ABSENT,
    CODE_EXISTS,
    CODE_FULL,
    CODE_LIMIT,
    CODE_MALFORMED,
    CODE_OK,
    MAX_MEMBERS,
    OP_CREATE,
    Command,
    add,
    count_pass,
    create,
    destroy,
    remove,
    replace,
)
from chn_ecmp_model import registers as reg
from chn_ecmp_model.commands import BUCKETS_FIELD, MEMBER_FIELD, NEW_MEMBER_FIELD, RESERVED_FIELDS
from chn_env import TestFailure, read_bit

SEEDS = {
    "registers": 0xEC0101,
    "lookups": 0xEC0201,
    "resilience": 0xEC0301,
    "review": 0xEC0401,
    "errors": 0xEC0501,
    "queue": 0xEC0601,
    "reuse": 0xEC0701,
    "reset": 0xEC0801,
    "targets": 0xEC0901,
}

SIZES        = (64, 128, 256, 512, 1024, 2048, 4096)
MAINT_SHARE  = 8
CHANGE_LIMIT = 110000
BIG_GROUP    = 4096
OK_ONLY      = (CODE_OK,)


def member_bound(buckets, share=MAINT_SHARE):
    """The specification's bound on an ADD, REMOVE or REPLACE, transfer to status offered."""
    return share * (3 * buckets + 2) + 400


def create_bound(buckets, share=MAINT_SHARE):
    return share * (buckets + 2) + 400


def destroy_bound(share=MAINT_SHARE):
    return share * 2 + 400


def command_cycles(records):
    """Cycles from the later of a command's transfer and the previous status to its own status offer."""
    previous = -1
    for record in records:
        yield record.offered - max(record.transfer, previous)
        previous = record.status_cycle


async def start(dut, name, cycle_limit, **options):
    env = EcmpEnv(dut, SEEDS[name])
    await env.start(cycle_limit=cycle_limit, **options)
    return env, random.Random(SEEDS[name] + 1)


def new_member(env, generator, taken=()):
    while True:
        member = env.pass_through_nh(generator)
        if member not in taken:
            return member


async def send_all(env, commands, expect=None, window=QUEUE_DEPTH):
    """Commands with up to window in flight; returns their records."""
    records = []
    for command in commands:
        await env.until(lambda: len(env.order) < window, 200000, "room in the command window")
        records.append(await env.send(command, expect=expect, wait=False))
    await env.settle()
    return records


async def build_group(env, generator, group, buckets, members):
    """CREATE a group and ADD members to it; returns the members."""
    chosen = []
    for _ in range(members):
        chosen.append(new_member(env, generator, chosen))
    await send_all(env, [create(group, buckets)] + [add(group, member) for member in chosen], expect=OK_ONLY)
    return chosen


def members_of(env, group):
    view = env.model.current(group)
    return [] if view is None else [member for member, _ in count_pass(view.buckets)]


def member_change(env, generator, group):
    """A random ADD, REMOVE or REPLACE on an active group."""
    members = members_of(env, group)
    choice = generator.random()
    if not members or (choice < 0.45 and len(members) < MAX_MEMBERS):
        return add(group, new_member(env, generator, members))
    if choice < 0.75 and len(members) > 1:
        return remove(group, generator.choice(members))
    return replace(group, generator.choice(members), new_member(env, generator, members))


def group_buckets(env, group):
    view = env.model.current(group)
    return None if view is None else list(view.buckets)


async def check_group(env, group, label):
    """Every bucket of a group through lookups, against the model."""
    expected = group_buckets(env, group)
    size = len(expected) if expected is not None else 64
    seen = await env.read_group(group, size)
    if expected is None:
        expected = [None] * size
    wrong = [bucket for bucket in range(size) if seen[bucket] != expected[bucket]]
    if wrong:
        env.error(f"{label}: {len(wrong)} buckets of group {group} differ from the model, first {wrong[0]}")
    return seen


# -----------------------------------------------------------------------------
# 1. Initialization and registers
# -----------------------------------------------------------------------------


async def init_registers(dut):
    env = EcmpEnv(dut, SEEDS["registers"])
    generator = random.Random(SEEDS["registers"] + 1)
    await env.start(wait_ready=False, cycle_limit=40000)
    await watch_initialization(env)

    for register in env.map:
        seen = await env.read(register.address)
        if seen & ~register.mask:
            env.error(f"{register.name} reads 0x{seen:08x}, its reserved bits set")
        expected = reg.STATUS_INIT_DONE if register.address == reg.STATUS else register.reset
        if seen != expected:
            env.error(f"{register.name} resets to 0x{seen:08x}, expected 0x{expected:08x}")
    for low_bits in (1, 2, 3):
        seen = await env.read(reg.ID | low_bits)
        if seen != reg.ID_VALUE:
            env.error(f"ID read at offset {low_bits} gives 0x{seen:08x}")

    for address in env.map.unmapped_samples():
        await env.read(address, error=True)
        await env.write(address, generator.getrandbits(32), error=True)

    for register in env.map:
        if register.access != "RO":
            continue
        before = await env.read(register.address)
        await env.write(register.address, ~before & 0xFFFFFFFF, error=True)
        after = await env.read(register.address)
        if after != before:
            env.error(f"{register.name} changed from 0x{before:x} to 0x{after:x} on a refused write")

    await check_read_write(env, generator)
    await check_strobes(env)
    await check_counters(env, generator)
    env.check()


async def watch_initialization(env):
    """STATUS read from the first cycle out of reset until the ports are ready."""
    readings = []
    await env.until(lambda: env.reset_release is not None, 100, "reset release")
    while env.ready_cycle is None:
        value = await env.read(reg.STATUS)
        readings.append((env.apb_accesses[-1][0], value))
        if env.cycle - env.reset_release > 4 * INIT_LIMIT:
            raise TestFailure("initialization did not finish")
    for _ in range(2):
        value = await env.read(reg.STATUS)
        readings.append((env.apb_accesses[-1][0], value))
    done_cycle = next((cycle for cycle, value in readings if value & reg.STATUS_INIT_DONE), None)
    for cycle, value in readings:
        if cycle > env.ready_cycle and not value & reg.STATUS_INIT_DONE:
            env.error(f"STATUS[0] clear in cycle {cycle} after the ports became ready in {env.ready_cycle}")
        if value & reg.STATUS_BUSY:
            env.error(f"STATUS[1] set in cycle {cycle} with no command")
    if done_cycle is None:
        env.error("STATUS[0] never read as set")
        return
    took = done_cycle - env.reset_release - RESET_DELAY
    env.figure("initialization: STATUS[0] read set %d cycles after the core left reset (limit %d)", took, INIT_LIMIT)
    if took > INIT_LIMIT:
        env.error(f"STATUS[0] set {took} cycles after the core left reset, limit {INIT_LIMIT}")
    before = max((cycle for cycle, value in readings if not value & reg.STATUS_INIT_DONE), default=None)
    if before is not None and env.ready_cycle > before + 3 + READY_AFTER and env.ready_cycle > done_cycle + READY_AFTER:
        env.error(f"ports ready in cycle {env.ready_cycle}, STATUS[0] was set by cycle {done_cycle}")


async def check_read_write(env, generator):
    legal = {
        reg.GROUP_BASE: lambda value: (value & ~0x3FF) | (generator.randrange(16) << 10),
        reg.MAINT_SHARE: lambda value: (value & ~0x1F) | generator.randint(2, 31),
    }
    for port in range(env.ports):
        legal[reg.port_weight(port)] = lambda value: (value & ~0xFF) | generator.randint(1, 255)
    for register in env.map:
        if register.access != "RW":
            continue
        for _ in range(3):
            value = legal[register.address](generator.getrandbits(32))
            await env.write(register.address, value)
            seen = await env.read(register.address)
            if seen != value & register.mask:
                env.error(f"{register.name} reads 0x{seen:08x} after writing 0x{value:08x}")
        await env.write(register.address, register.reset)

    refused = [(reg.GROUP_BASE, 0x3C01), (reg.GROUP_BASE, 0x0200), (reg.MAINT_SHARE, 0), (reg.MAINT_SHARE, 1)]
    refused += [(reg.MAINT_SHARE, 0x20), (reg.MAINT_SHARE, 0x41)]
    refused += [(reg.port_weight(port), value) for port in range(env.ports) for value in (0, 0x100)]
    for address, value in refused:
        await env.write(address, value, error=True)
        seen = await env.read(address)
        if seen != env.map[address].reset:
            env.error(f"{env.map.name(address)} reads 0x{seen:x} after a refused write of 0x{value:x}")


async def check_strobes(env):
    await env.write(reg.MAINT_SHARE, 0x00000011, strobe=0x1)
    await env.write(reg.MAINT_SHARE, 0x00000000, strobe=0x2)
    await env.expect_register(reg.MAINT_SHARE, 0x11)
    await env.write(reg.MAINT_SHARE, 0x00000000, strobe=0x0)
    await env.expect_register(reg.MAINT_SHARE, 0x11)
    await env.write(reg.MAINT_SHARE, MAINT_SHARE)

    await env.write(reg.GROUP_BASE, 0x00000401, strobe=0x2)
    await env.expect_register(reg.GROUP_BASE, 0x0400)
    await env.write(reg.GROUP_BASE, 0x00000005, strobe=0x1, error=True)
    await env.write(reg.GROUP_BASE, 0x00003C00, strobe=0x3)
    await env.expect_register(reg.GROUP_BASE, 0x3C00)

    await env.write(reg.port_weight(2), 0x000000C3, strobe=0x1)
    await env.write(reg.port_weight(2), 0x0, strobe=0xE)
    await env.expect_register(reg.port_weight(2), 0xC3)
    await env.write(reg.port_weight(2), 1)


async def check_counters(env, generator):
    """Counters against counted events, then clearing writes of any strobe."""
    await build_group(env, generator, 7, 128, 3)
    await send_all(env, [destroy(9), Command(9, group=1), add(7, env.group_nh(3))])
    env.all_ports(env.mixed_source(generator, [7, 8], pass_rate=0.3), valid_rate=0.7)
    await env.cycles(400)
    await env.drain_lookups()
    await env.check_counters()

    counters = [register.address for register in env.map if register.counter]
    for address in counters:
        strobe = generator.choice((0x0, 0x1, 0xF, 0x8))
        await env.write(address, generator.getrandbits(32), strobe=strobe)
        await env.expect_register(address, 0)
    env.clear_counts()
    env.all_ports(env.mixed_source(generator, [7, 8], pass_rate=0.3))
    await env.cycles(200)
    await env.drain_lookups()
    await env.check_counters()

    # A clear under traffic keeps only events after its access phase
    env.all_ports(env.mixed_source(generator, [7], pass_rate=0.0))
    await env.cycles(100)
    cleared = {}
    for address in (reg.lookups(0), reg.RESOLVED):
        await env.write(address, 0)
        cleared[address] = env.apb_accesses[-1][0]
    await env.cycles(100)
    await env.drain_lookups()
    for address, ports in ((reg.lookups(0), [0]), (reg.RESOLVED, range(env.ports))):
        accepts = [accept for port in ports for accept in env.port[port].accepts]
        low = sum(1 for accept in accepts if accept > cleared[address])
        high = sum(1 for accept in accepts if accept + LATENCY + 2 > cleared[address])
        seen = await env.read(address)
        if not low <= seen <= high:
            env.error(f"{env.map.name(address)} reads {seen} after a clear under traffic, expected {low} to {high}")


# -----------------------------------------------------------------------------
# 2. Lookups at full rate, with commands running
# -----------------------------------------------------------------------------


async def lookups_full_rate(dut, cycles=6000, commands=14):
    env, generator = await start(dut, "lookups", 120000)

    # Latency of a lone request on an idle port
    for port in range(env.ports):
        env.traffic(port, one_shot((env.pass_through_nh(generator), 1)))
        await env.cycles(30)
        env.stop_traffic()
    idle = [latency for state in env.port for latency in state.latencies]
    env.figure(
        "latency: transfer to result %s cycles on an idle port, so accept to result %s with the accept "
        "two cycles after the transfer (target L = %d, at most %d)",
        sorted(set(idle)),
        sorted({value - 2 for value in idle}),
        LATENCY,
        LATENCY_LIMIT,
    )
    if any(value != LATENCY + 2 for value in idle):
        env.error(f"a lone request took {idle} cycles from transfer to result, expected {LATENCY + 2}")

    groups = {}
    sizes = [64, 128, 256, 512, 1024, 4096, 64, 256]
    for group, size in zip((0, 1, 2, 300, 511, 512, 1000, 1023), sizes):
        groups[group] = size
    await send_all(env, [create(group, size) for group, size in groups.items()], expect=OK_ONLY)
    adds = []
    for group in groups:
        if group == 1000:
            continue
        taken = []
        for _ in range(2 if groups[group] > 256 else generator.randint(1, 6)):
            taken.append(new_member(env, generator, taken))
            adds.append(add(group, taken[-1]))
    env.log.info("groups created")
    await send_all(env, adds, expect=OK_ONLY)
    env.log.info("members added")
    live = [group for group in groups if group != 1023]
    source = env.mixed_source(generator, live + [5, 1023], pass_rate=0.15)
    for port, credit_rate in enumerate((1.0, 1.0, 0.6, 0.3)):
        env.traffic(port, source, credit_rate=credit_rate)

    begin = env.cycle
    sent = 0
    while env.cycle - begin < cycles or sent < commands:
        if len(env.order) < 2 and sent < commands:
            group = generator.choice([group for group in live if groups[group] <= 128])
            await env.send(member_change(env, generator, group), wait=False)
            sent += 1
        await env.cycles(generator.randrange(1, 40))
    await env.settle()

    # A port without credit returns stops after CREDITS results
    env.traffic(1, source, credit_rate=0.0)
    await env.cycles(200)
    before = env.port[1].results
    await env.cycles(300)
    if env.port[1].results != before or credits_left(env, 1) != 0:
        env.error(f"port 1: {env.port[1].results - before} results while it had no credit left")
    waiting = len(env.port[1].pending)
    env.log.info("port 1 without credits: %d requests wait in its queue", waiting)
    if waiting != PORT_QUEUE:
        env.error(f"port 1 without credits: {waiting} requests taken beyond its credits, its queue holds {PORT_QUEUE}")
    env.traffic(1, source)
    await env.cycles(300)
    await env.drain_lookups()

    low, high = env.latency_summary()
    results = [state.results for state in env.port]
    env.log.info("results per port %s, transfer to result %s..%s cycles, %d commands", results, low, high, sent)
    if min(results) == 0:
        env.error(f"a port returned no result: {results}")
    for group in live:
        if groups[group] <= 1024:
            await check_group(env, group, "after the traffic")
    await env.check_counters()
    env.check()


def one_shot(item):
    items = [item]

    def source():
        return items.pop() if items else None

    return source


def credits_left(env, port):
    state = env.port[port]
    return CREDITS + len(state.returns) - state.results


# -----------------------------------------------------------------------------
# 3. Resilience
# -----------------------------------------------------------------------------


async def resilience(dut, changes=10):
    env, generator = await start(dut, "resilience", 150000)
    for group, size in ((40, 64), (41, 256), (42, 1024)):
        await env.send(create(group, size), expect=OK_ONLY)
        for step in range(changes + (3 if size == 64 else 0)):
            command = member_change(env, generator, group) if step >= 2 else add(group, new_member(env, generator))
            await resilient_change(env, group, size, command)
        await resilient_change(env, group, size, remove(group, members_of(env, group)[0]))
        while len(members_of(env, group)) > 1:
            await env.send(remove(group, members_of(env, group)[-1]), expect=OK_ONLY)
        await resilient_change(env, group, size, remove(group, members_of(env, group)[0]))
    env.check()


async def resilient_change(env, group, size, command):
    """One change with every bucket read before and after it."""
    before = await env.read_group(group, size)
    rewrites = await env.read(reg.REWRITES)
    record = await env.send(command, expect=OK_ONLY)
    await env.settle()
    after = await env.read_group(group, size)
    rewrites = (await env.read(reg.REWRITES) - rewrites) & 0xFFFFFFFF
    compare_change(env, record, before, after, rewrites)


def compare_change(env, record, before, after, rewrites):
    """Buckets that changed against the minimum and the model's rewrites."""
    command = record.command
    if record.entry is None:
        env.error(f"{command}: no frame seen for it")
        return
    outcome = record.entry.outcome
    changed = [bucket for bucket in range(len(before)) if before[bucket] != after[bucket]]
    env.log.info("%s: %d buckets changed, minimum %d, REWRITES +%d", command, len(changed), outcome.minimum, rewrites)
    if len(changed) != outcome.minimum:
        env.error(f"{command}: {len(changed)} buckets changed, the minimum is {outcome.minimum}")
    if changed != outcome.written:
        env.error(f"{command}: buckets {changed[:8]} changed, the model rewrites {outcome.written[:8]}")
    if rewrites != outcome.minimum:
        env.error(f"{command}: REWRITES rose by {rewrites}, {outcome.minimum} buckets were rewritten")


# -----------------------------------------------------------------------------
# 4. Review cases
# -----------------------------------------------------------------------------


async def remove_from_one_bucket_members(dut):
    """REMOVE with 64 members of one bucket each, then from counts 11, 11, 11, 11, 10, 10."""
    env, generator = await start(dut, "review", 200000)
    group = 77
    members = await build_group(env, generator, group, 64, 64)
    await check_group(env, group, "64 members")
    for position in (0, 63):
        working = [member for member, _ in count_pass(group_buckets(env, group))]
        removed = working[position]
        record = await env.send(remove(group, removed), expect=OK_ONLY)
        seen = await check_group(env, group, f"after removing the member at index {position}")
        if removed in seen or None in seen:
            env.error(f"removing index {position}: a bucket kept the removed member or went empty")
        if len(record.entry.outcome.written) != 1:
            env.error(f"removing index {position}: the model rewrote {len(record.entry.outcome.written)} buckets")
        await env.send(add(group, removed), expect=OK_ONLY)
        await env.send(add(group, new_member(env, generator, members)), expect=(CODE_LIMIT,))
        await check_group(env, group, f"after adding back the member of index {position}")

    # ADD seven members and REMOVE the last gives counts 11, 11, 11, 11, 10, 10 in first-seen order
    group = 78
    seven = await build_group(env, generator, group, 64, 7)
    await env.send(remove(group, seven[-1]), expect=OK_ONLY)
    seen = await check_group(env, group, "six members")
    counts = [count for _, count in count_pass(seen)]
    if counts != [11, 11, 11, 11, 10, 10]:
        env.error(f"counts {counts} in first-seen order, expected 11, 11, 11, 11, 10, 10")
    working = [member for member, _ in count_pass(seen)]
    await env.send(remove(group, working[0]), expect=OK_ONLY)
    after = await check_group(env, group, "after removing index 0 of six")
    given = [working.index(after[bucket]) for bucket in range(64) if seen[bucket] == working[0]]
    if given != [1, 1, 2, 2, 3, 3, 4, 4, 4, 5, 5]:
        env.error(f"the buckets of index 0 went to indexes {given}, expected 1, 1, 2, 2, 3, 3, 4, 4, 4, 5, 5")
    env.check()


async def refusals_leave_buckets(dut):
    """REPLACE onto a member, ADD of a member, REMOVE of a stranger: buckets unchanged."""
    env, generator = await start(dut, "review", 60000)
    group = 500
    members = await build_group(env, generator, group, 256, 5)
    stranger = new_member(env, generator, members)
    cases = [
        (replace(group, members[1], members[3]), CODE_EXISTS),
        (replace(group, members[2], members[2]), CODE_EXISTS),
        (add(group, members[4]), CODE_EXISTS),
        (remove(group, stranger), CODE_ABSENT),
        (replace(group, stranger, members[0]), CODE_ABSENT),
        (replace(group, stranger, new_member(env, generator, members)), CODE_ABSENT),
    ]
    env.all_ports(env.mixed_source(generator, [group], pass_rate=0.0), valid_rate=0.5)
    for command, code in cases:
        before = await env.read_group(group, 256)
        rewrites = await env.read(reg.REWRITES)
        await env.send(command, expect=(code,))
        await env.settle()
        after = await env.read_group(group, 256)
        if after != before:
            changed = sum(1 for bucket in range(256) if after[bucket] != before[bucket])
            env.error(f"{command}: refused, yet {changed} buckets changed")
        if await env.read(reg.REWRITES) != rewrites:
            env.error(f"{command}: refused, yet REWRITES moved")
    await env.drain_lookups()
    env.check()


async def every_group_live(dut, mixed_commands=200):
    """1,024 groups at 64 buckets, then DESTROY and CREATE at mixed sizes until full."""
    env, generator = await start(dut, "review", 400000)
    env.all_ports(env.mixed_source(generator, range(1024), pass_rate=0.1), valid_rate=0.05)
    records = await send_all(env, [create(group, 64) for group in range(1024)], expect=OK_ONLY)
    took = sorted(command_cycles(records))
    env.figure(
        "CREATE of 64 buckets at light lookup load: %d to %d cycles from its start to its status, median %d (bound %d)",
        took[0],
        took[-1],
        took[len(took) // 2],
        create_bound(64),
    )
    if took[-1] > create_bound(64):
        env.error(f"a CREATE of 64 buckets took {took[-1]} cycles, over the bound of {create_bound(64)}")
    await env.check_occupancy()
    await send_all(env, [create(generator.randrange(1024), 64) for _ in range(4)], expect=(CODE_EXISTS,))

    # A lone free unit goes before a free pair is split, so the pair still takes a 128-bucket group
    await send_all(env, [destroy(0), destroy(1), destroy(5)], expect=OK_ONLY)
    await send_all(env, [create(0, 64), create(1, 128), create(5, 64)], expect=(CODE_OK, CODE_OK, CODE_FULL))
    if [env.model.current(group) is not None for group in (0, 1, 5)] != [True, True, False]:
        env.error("the model placed the lone unit and the pair differently from the smallest-block rule")
    await env.check_occupancy()
    sample = generator.sample(range(1024), 12)
    await send_all(env, [add(group, new_member(env, generator)) for group in sample], expect=OK_ONLY)

    weights = (30, 20, 15, 12, 10, 8, 5)
    refused_full = 0
    for _ in range(0, mixed_commands, 50):
        commands = []
        for _ in range(50):
            group = generator.randrange(1024)
            if env.model.current(group) is not None and generator.random() < 0.55:
                commands.append(destroy(group))
            else:
                commands.append(create(group, generator.choices(SIZES, weights)[0]))
        records = await send_all(env, commands)
        refused_full += sum(1 for record in records if record.status.code == CODE_FULL)
        await env.check_occupancy()
    env.log.info("mixed phase: %d commands, %d refused full", mixed_commands, refused_full)
    if refused_full == 0:
        env.error("no CREATE of the mixed phase was refused full")

    # Fill what is left with the smallest groups
    free = [group for group in range(1024) if env.model.current(group) is None]
    await send_all(env, [create(group, 64) for group in free])
    await env.check_occupancy()
    if env.model.tables.free_buckets != 0:
        env.error(f"{env.model.tables.free_buckets} buckets free after creating every absent group at 64")
    await env.drain_lookups()
    for group in generator.sample([group for group in range(1024) if env.model.current(group)], 6):
        await check_group(env, group, "after the mixed phase")
    env.check()


# -----------------------------------------------------------------------------
# 5. Command errors, queue and status backpressure
# -----------------------------------------------------------------------------


def malformed_commands(env, generator):
    base = env.group_base
    commands = [Command(opcode, group=3) for opcode in (0, 6, 7, 15)]
    for field in RESERVED_FIELDS:
        low, width = field
        for bit in (low, low + width - 1, low + generator.randrange(width)):
            command = add(3, 5)
            command.reserved = 1 << bit
            commands.append(command)
    unused = {
        1: (MEMBER_FIELD, NEW_MEMBER_FIELD),
        2: (BUCKETS_FIELD, MEMBER_FIELD, NEW_MEMBER_FIELD),
        3: (BUCKETS_FIELD, NEW_MEMBER_FIELD),
        4: (BUCKETS_FIELD, NEW_MEMBER_FIELD),
        5: (BUCKETS_FIELD,),
    }
    for opcode, fields in unused.items():
        for field in fields:
            command = Command(opcode, group=3)
            if opcode == 1:
                command.buckets = 64
            if opcode in (3, 4, 5):
                command.member = 9
            if opcode == 5:
                command.new_member = 10
            low, width = field
            commands.append(Command.decode(command.encode() | (1 << (low + generator.randrange(width)))))
    commands += [create(1024, 64), create(0xFFFF, 64), destroy(1024), add(2048, 5), remove(0x8000, 5)]
    commands += [create(3, buckets) for buckets in (0, 32, 63, 65, 96, 8192, 0xFFFF, 3000)]
    commands += [add(3, base), add(3, base | 0x3FF), replace(3, 5, base | 17), replace(3, base, base | 1)]
    return commands


async def command_errors(dut):
    env, generator = await start(dut, "errors", 80000)
    env.all_ports(env.mixed_source(generator, [3, 4], pass_rate=0.2), valid_rate=0.5)
    await build_group(env, generator, 4, 64, 2)
    for command in malformed_commands(env, generator):
        await env.send(command, expect=(CODE_MALFORMED,))
    for beats in (2, 3, 5):
        await env.send(create(3, 64), expect=(CODE_MALFORMED,), beats=beats)
    await send_all(env, [create(3, 128), add(3, 5)], expect=OK_ONLY)

    # GROUP_BASE decides which members name a group, for commands after the write
    await env.drain_lookups()
    await env.write(reg.GROUP_BASE, 0x0400)
    await env.send(add(3, 0x0400 | 9), expect=(CODE_MALFORMED,))
    await env.send(add(3, 0x3C00 | 9), expect=OK_ONLY)
    await env.send(replace(3, 0x3C00 | 9, 0x07FF), expect=(CODE_MALFORMED,))
    await env.send(replace(3, 0x3C00 | 9, 0x3FFF), expect=OK_ONLY)
    env.all_ports(env.mixed_source(generator, [3, 4], pass_rate=0.3), valid_rate=0.5)
    await env.cycles(300)
    await env.drain_lookups()
    await env.write(reg.GROUP_BASE, 0x3C00)
    await env.send(remove(3, 0x3FFF), expect=OK_ONLY)
    await env.send(remove(3, 0x3FFF), expect=(CODE_ABSENT,))

    # Refusals in order
    refusals = [
        (add(900, env.group_base | 1), CODE_MALFORMED),
        (destroy(900), CODE_ABSENT),
        (add(900, 5), CODE_ABSENT),
        (remove(900, 5), CODE_ABSENT),
        (replace(900, 5, 6), CODE_ABSENT),
        (create(4, 4096), CODE_EXISTS),
        (remove(4, 12345 & 0x3BFF), CODE_ABSENT),
        (replace(4, 777, members_of(env, 4)[0]), CODE_ABSENT),
    ]
    for command, code in refusals:
        await env.send(command, expect=(code,))
    await env.send(create(900, 64), expect=OK_ONLY)
    members = [new_member(env, generator) for _ in range(MAX_MEMBERS)]
    members = list(dict.fromkeys(members))
    await send_all(env, [add(900, member) for member in members[:MAX_MEMBERS]], expect=OK_ONLY)
    while len(members_of(env, 900)) < MAX_MEMBERS:
        await env.send(add(900, new_member(env, generator, members_of(env, 900))), expect=OK_ONLY)
    await env.send(add(900, members_of(env, 900)[5]), expect=(CODE_EXISTS,))
    await env.send(add(900, new_member(env, generator, members_of(env, 900))), expect=(CODE_LIMIT,))
    await env.send(destroy(900), expect=OK_ONLY)
    await env.send(destroy(900), expect=(CODE_ABSENT,))
    await env.drain_lookups()
    await env.check_counters()
    env.check()


async def queue_full(dut):
    """Status held back: the queue fills, cmd_tready falls, and nothing is lost."""
    env, generator = await start(dut, "queue", 60000)
    env.all_ports(env.mixed_source(generator, [10, 11], pass_rate=0.2), valid_rate=0.6)
    await build_group(env, generator, 10, 64, 3)

    # Busy and occupancy move before the status of a CREATE or DESTROY transfers
    for command in (create(12, 1024), destroy(12)):
        env.sts.pause = True
        groups = env.model.tables.active_groups
        record = await env.send(command, expect=OK_ONLY, wait=False)
        if command.opcode == OP_CREATE:
            await env.cycles(300)
            await env.expect_register(reg.GROUPS, groups)
            await env.expect_register(reg.FREE_BUCKETS, env.model.tables.free_buckets)
        await env.until(lambda: record.offered >= 0, 20000, "the status offer")
        await env.cycles(2)
        await env.expect_register(reg.STATUS, reg.STATUS_INIT_DONE | reg.STATUS_BUSY)
        await env.check_occupancy()
        env.sts.pause = False
        await env.wait_status(record)
        await env.cycles(2)
        await env.expect_register(reg.STATUS, reg.STATUS_INIT_DONE)

    env.sts.pause = True
    records = []
    for index in range(QUEUE_DEPTH + 5):
        command = member_change(env, generator, 10) if index % 3 == 0 else destroy(600 + index)
        records.append(await env.send(command, wait=False))
    await env.cycles(2000)
    taken = sum(1 for record in records if record.transfer >= 0)
    ready = int(env.dut.cmd_tready.value)
    status = await env.read(reg.STATUS)
    env.log.info(
        "status held: %d commands transferred, cmd_tready %d, first status offered in cycle %d, STATUS 0x%x",
        taken,
        ready,
        records[0].offered,
        status,
    )
    if taken != QUEUE_DEPTH:
        env.error(f"status held: {taken} commands transferred, expected {QUEUE_DEPTH} with the one holding its status")
    if ready:
        env.error("status held: cmd_tready high with the command queue full")
    env.sts.pause = False
    await env.settle()
    if any(record.status is None or record.status.code < 0 for record in records):
        env.error("status held: a command was lost")
    await env.drain_lookups()
    await env.check_counters()
    env.check()


async def status_backpressure(dut, stream=40):
    env, generator = await start(dut, "queue", 150000)
    env.all_ports(env.mixed_source(generator, [10, 11], pass_rate=0.2), valid_rate=0.6)
    await build_group(env, generator, 10, 64, 3)

    env.set_status_backpressure(0.3)
    commands = []
    for index in range(stream):
        group = generator.choice((10, 11))
        if env.model.current(11) is None and group == 11:
            commands.append(create(11, generator.choice((64, 128))))
        elif index % 9 == 8:
            commands.append(destroy(11))
        else:
            commands.append(member_change(env, generator, group) if env.model.current(group) else destroy(group))
        await env.send(commands[-1], wait=False)
        await env.until(lambda: len(env.order) < QUEUE_DEPTH + 2, 200000, "room in the command queue")
    env.set_status_backpressure(1.0)
    await env.settle()
    await env.drain_lookups()
    await env.check_counters()
    env.check()


# -----------------------------------------------------------------------------
# 6. Region reuse under load
# -----------------------------------------------------------------------------


async def destroy_create_reuse(dut, rounds=4):
    env, generator = await start(dut, "reuse", 150000)
    first, second = 20, 21
    await build_group(env, generator, first, 256, 3)
    env.all_ports(env.mixed_source(generator, [first, second], pass_rate=0.05))
    await env.cycles(100)
    took = []
    for round_index in range(rounds):
        old, new = (first, second) if round_index % 2 == 0 else (second, first)
        base = env.model.current(old).base
        destroyed = await env.send(destroy(old), expect=OK_ONLY, wait=False)
        await env.send(create(new, 256), expect=OK_ONLY, wait=False)
        members = [new_member(env, generator) for _ in range(generator.randint(1, 3))]
        for member in dict.fromkeys(members):
            await env.send(add(new, member), expect=OK_ONLY, wait=False)
        await env.settle()
        took.append(destroyed.offered - destroyed.transfer)
        if env.model.current(new).base != base:
            env.error(f"round {round_index}: the new group took unit {env.model.current(new).base}, not {base}")
        await env.cycles(generator.randrange(50, 300))
    env.figure("DESTROY at full lookup load: %s cycles from transfer to status (bound %d)", took, destroy_bound())
    if max(took) > destroy_bound():
        env.error(f"a DESTROY took {max(took)} cycles, over the bound of {destroy_bound()}")
    await env.drain_lookups()
    await env.check_counters()
    env.check()


# -----------------------------------------------------------------------------
# 7. Resets
# -----------------------------------------------------------------------------


async def reset_mid_command(dut):
    env, generator = await start(dut, "reset", 120000)
    group = 33
    await build_group(env, generator, group, 1024, 3)
    await env.write(reg.MAINT_SHARE, 5)
    await env.write(reg.port_weight(1), 7)
    source = env.mixed_source(generator, [group, 34], pass_rate=0.2)
    env.all_ports(source, credit_rate=0.8)
    await env.send(add(group, new_member(env, generator)), wait=False)
    await env.send(create(34, 128), wait=False)
    await env.cycles(generator.randrange(300, 3000))
    busy = await env.read(reg.STATUS)
    if not busy & reg.STATUS_BUSY:
        env.error(f"STATUS reads 0x{busy:x} while an ADD on 1,024 buckets runs")
    await env.reset(cycles=3)
    await check_after_reset(env)
    await env.drain_lookups()
    await env.check_counters()
    for checked in (group, 34):
        await check_group(env, checked, "after a reset in mid-command")

    # Reset with traffic alone in flight
    env.all_ports(source, credit_rate=0.7)
    await build_group(env, generator, group, 64, 2)
    await env.cycles(generator.randrange(20, 200))
    await env.reset(cycles=2)
    await check_after_reset(env)

    # Credits are back at CREDITS on every port
    env.all_ports(source, credit_rate=0.0)
    await env.cycles(400)
    for port, state in enumerate(env.port):
        if state.results != CREDITS + len(state.returns):
            env.error(f"port {port}: {state.results} results with {CREDITS} credits and {len(state.returns)} returned")
    env.stop_traffic()
    for state in env.port:
        state.credit_rate = 1.0
    await env.drain_lookups()
    await env.send(create(group, 64), expect=OK_ONLY)
    await env.send(add(group, 42), expect=OK_ONLY)
    await check_group(env, group, "after the resets")
    env.check()


async def check_after_reset(env):
    for register in env.map:
        if register.counter:
            continue
        expected = reg.STATUS_INIT_DONE if register.address == reg.STATUS else register.reset
        await env.expect_register(register.address, expected)


async def reset_first_cycle(dut):
    """Lookups, a command and register accesses from the first cycle allowed after reset."""
    env = EcmpEnv(dut, SEEDS["reset"] + 2)
    generator = random.Random(SEEDS["reset"] + 3)
    env.all_ports(env.mixed_source(generator, [1], pass_rate=0.5))
    await env.start(wait_ready=False, cycle_limit=30000)
    first = await env.send(create(1, 64), expect=OK_ONLY, wait=False)
    await env.wait_ready()
    await env.wait_status(first)
    check_first_transfers(env, first)

    for round_index in range(2):
        await env.cycles(generator.randrange(50, 300))
        cocotb.start_soon(access_in_reset(env))
        await env.reset(cycles=5 + round_index, wait_ready=False)
        await registers_in_first_cycle(env)
        record = await env.send(create(1, 128), expect=OK_ONLY, wait=False)
        await env.wait_ready()
        await env.wait_status(record)
        check_first_transfers(env, record)
        await env.send(add(1, 99), expect=OK_ONLY)
    await env.cycles(200)
    await env.drain_lookups()
    env.check()


def check_first_transfers(env, record):
    if record.transfer != env.cmd_first_ready:
        env.error(f"command offered before ready transferred in {record.transfer}, ready rose in {env.cmd_first_ready}")
    for port, state in enumerate(env.port):
        if not state.transfer_at_ready:
            env.error(f"port {port}: the request offered when ready rose did not transfer in that cycle")


async def access_in_reset(env):
    """An APB access held while rst_n is low, which must not complete."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.apb_paddr.value = reg.ID
    dut.apb_pwrite.value = 0
    dut.apb_psel.value = 1
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(2):
        await ReadOnly()
        if read_bit(dut.apb_pready) != 0:
            env.error("apb_pready high in reset")
        await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0


async def registers_in_first_cycle(env):
    """A read and a write whose setup phase is the first cycle after the core leaves reset."""
    for _ in range(RESET_DELAY):
        await RisingEdge(env.dut.clk)
    pready, pslverr, data = await env.manual_access(reg.ID)
    if (pready, pslverr, data) != (1, 0, reg.ID_VALUE):
        env.error(f"first-cycle read of ID: pready {pready} pslverr {pslverr} data 0x{data:08x}")
    pready, pslverr, _ = await env.manual_access(reg.MAINT_SHARE, write=True, data=12)
    if (pready, pslverr) != (1, 0):
        env.error(f"write of MAINT_SHARE after reset: pready {pready} pslverr {pslverr}")
    pready, pslverr, data = await env.manual_access(reg.MAINT_SHARE)
    if (pready, pslverr, data) != (1, 0, 12):
        env.error(f"MAINT_SHARE read after reset: pready {pready} pslverr {pslverr} data {data}")
    await env.write(reg.MAINT_SHARE, MAINT_SHARE)


# -----------------------------------------------------------------------------
# 8. Targets
# -----------------------------------------------------------------------------


async def big_group(env, generator, group, members):
    await env.send(create(group, BIG_GROUP), expect=OK_ONLY)
    chosen = []
    for _ in range(members):
        chosen.append(new_member(env, generator, chosen))
        await env.send(add(group, chosen[-1]), expect=OK_ONLY)
    return chosen


async def timed_change(env, command, label):
    """One command on the big group at full lookup load: cycles to its status and lookup share."""
    record = await env.send(command, expect=OK_ONLY, wait=False)
    await env.until(lambda: record.transfer >= 0, 200, "the command transfer")
    await env.wait_status(record, limit=CHANGE_LIMIT + 20000)
    await env.cycles(LATENCY + 4)
    took = record.offered - record.transfer
    share = sum(env.accepts_between(record.transfer + 1, record.offered)) / max(1, took - 1)
    bound = member_bound(BIG_GROUP)
    env.figure(
        "%s on %d buckets at full lookup load: %d cycles from transfer to status (target %d, bound %d), "
        "lookup share %.4f (target 0.875)",
        label,
        BIG_GROUP,
        took,
        CHANGE_LIMIT,
        bound,
        share,
    )
    if took > CHANGE_LIMIT:
        env.error(f"{label}: {took} cycles, over the target of {CHANGE_LIMIT}")
    if took > bound:
        env.error(f"{label}: {took} cycles, over the specification's bound of {bound}")
    if share < 7 / 8:
        env.error(f"{label}: lookups kept {share:.4f} of the slots, under 7/8")
    return record


async def lookup_share(dut):
    env, generator = await start(dut, "targets", 150000)
    group = 64
    members = await big_group(env, generator, group, 1)
    env.all_ports(env.mixed_source(generator, [group], pass_rate=0.25))
    await env.cycles(100)
    await timed_change(env, add(group, new_member(env, generator, members)), "ADD")
    await env.drain_lookups()
    env.check()


async def member_change_time(dut):
    env, generator = await start(dut, "targets", 400000)
    group = 128
    members = await big_group(env, generator, group, 3)
    env.all_ports(env.mixed_source(generator, [group, 129], pass_rate=0.25))
    added = new_member(env, generator, members)
    changes = (
        (add(group, added), "ADD"),
        (remove(group, members[1]), "REMOVE"),
        (replace(group, added, new_member(env, generator, members + [added])), "REPLACE"),
    )
    before = await env.read_group(group, BIG_GROUP)
    for command, label in changes:
        rewrites = await env.read(reg.REWRITES)
        await env.cycles(100)
        record = await timed_change(env, command, label)
        after = await env.read_group(group, BIG_GROUP)
        compare_change(env, record, before, after, (await env.read(reg.REWRITES) - rewrites) & 0xFFFFFFFF)
        before = after
    await env.drain_lookups()
    await env.check_counters()
    env.check()


async def share_setting(dut, size=256):
    """Lookup share and member change time at other MAINT_SHARE settings."""
    env, generator = await start(dut, "targets", 120000)
    group = 200
    members = await build_group(env, generator, group, size, 3)
    env.all_ports(env.mixed_source(generator, [group], pass_rate=0.25))
    for share in (3, 12):
        await env.write(reg.MAINT_SHARE, share)
        await env.cycles(50)
        removed = generator.choice(members)
        record = await env.send(remove(group, removed), expect=OK_ONLY, wait=False)
        await env.until(lambda: record.transfer >= 0, 200, "the command transfer")
        await env.wait_status(record)
        await env.cycles(LATENCY + 4)
        took = record.offered - record.transfer
        kept = sum(env.accepts_between(record.transfer + 1, record.offered)) / max(1, took - 1)
        bound = member_bound(size, share)
        env.figure(
            "MAINT_SHARE %d: REMOVE on %d buckets at full lookup load in %d cycles (bound %d), lookup share %.4f "
            "(target %.4f)",
            share,
            size,
            took,
            bound,
            kept,
            (share - 1) / share,
        )
        if took > bound:
            env.error(f"MAINT_SHARE {share}: REMOVE took {took} cycles, over the bound of {bound}")
        if kept < (share - 1) / share:
            env.error(f"MAINT_SHARE {share}: lookups kept {kept:.4f} of the slots, under {(share - 1) / share:.4f}")
        members.remove(removed)
        members.append(new_member(env, generator, members))
        await env.send(add(group, members[-1]), expect=OK_ONLY)
    await env.write(reg.MAINT_SHARE, MAINT_SHARE)
    await env.drain_lookups()
    await check_group(env, group, "after the share settings")
    env.check()


async def fairness(dut, window=3000):
    env, generator = await start(dut, "targets", 40000)
    await build_group(env, generator, 2, 256, 4)
    source = env.mixed_source(generator, [2], pass_rate=0.5)

    env.all_ports(source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = env.accepts_between(begin, end)
    total = sum(counts)
    for port in range(env.ports):
        share = counts[port] / total
        wait = env.max_wait(port, begin, end)
        env.figure("fairness, all saturated: port %d gets %.4f of the lookups, longest wait %s", port, share, wait)
        if share < 1 / env.ports - 0.01:
            env.error(f"saturated: port {port} gets {share:.4f} of the lookups with equal weights")
        if wait is not None and wait > 8:
            env.error(f"saturated: port {port} waited {wait} cycles at the arbiter")
    if total < 0.99 * (end - begin):
        env.error(f"saturated with no command: {total} lookups in {end - begin} cycles")

    weights = [1, 2, 3, 4]
    for port, weight in enumerate(weights):
        await env.write(reg.port_weight(port), weight)
    env.all_ports(source)
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = env.accepts_between(begin, end)
    total = sum(counts)
    for port, weight in enumerate(weights):
        share = counts[port] / total
        expected = weight / sum(weights)
        env.log.info("weights %s: port %d gets %.4f of lookups, expected %.4f", weights, port, share, expected)
        if abs(share - expected) > 0.02:
            env.error(f"weights {weights}: port {port} gets {share:.4f} of the lookups, expected {expected:.4f}")
    for port in range(env.ports):
        await env.write(reg.port_weight(port), 1)

    # The other ports ask a little over a quarter, so a fair arbiter leaves them at or above it
    offered = [3.0 / 4 if port == 0 else 1.1 / 4 for port in range(env.ports)]
    for port in range(env.ports):
        env.traffic(port, source, valid_rate=offered[port])
    await env.cycles(200)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    await env.drain_lookups()
    counts = env.accepts_between(begin, end)
    for port in range(1, env.ports):
        slots = counts[port] / (end - begin)
        wait = env.max_wait(port, begin, end)
        env.figure(
            "fairness, port 0 offering 3x: port %d gets %.4f of the slots (target 0.25), longest wait %s (limit 8)",
            port,
            slots,
            wait,
        )
        if slots < 1 / env.ports - 0.01:
            env.error(f"port 0 offering 3x: port {port} gets {slots:.4f} of the slots, under a quarter")
        if wait is not None and wait > 8:
            env.error(f"port 0 offering 3x: port {port} waited {wait} cycles at the arbiter")
    env.check()
