# =============================================================================
# chn_step_cases.py : long entries merged in group steps, retire times
# =============================================================================

import os
import random
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import Lock

from chn_cases import OK_ONLY, all_ports, load, wait_merged
from chn_env import LATENCY, Env, TestFailure, add, delete, format_address
from chn_model import CODE_FULL, CODE_OK, CODE_QUOTA, prefix_mask
from chn_model import registers as reg
from chn_model.commands import NUM_POOLS
from chn_routes import Churn, Sites, enterprise_table

SEEDS = {
    "long_over_chunks": 0x5EED0A01,
    "long_with_vrf_burst": 0x5EED0A02,
    "sustained_churn": 0x5EED0A03,
    "share_in_long_merge": 0x5EED0A04,
}

LF1, C2, LF2, C3, LF3 = range(NUM_POOLS)

PAGE_WORDS    = (16, 4, 64, 4, 64)
UPDATE_LIMIT  = 16000
PERIOD        = 4000
DECIDED       = (CODE_OK, CODE_QUOTA, CODE_FULL)
LENGTH_CLASSES = ((0, 0), (1, 9), (10, 15), (16, 24), (25, 32))

# The suite sends 40 commands of churn, which settle the delta buffer at the
# sustained rate and reach the figure. The run of record (CHN_RECORD=1, under
# make capacity) sends the 120 of the figures of record.
RECORD         = os.environ.get("CHN_RECORD") == "1"
CHURN_COMMANDS = 120 if RECORD else 40


def is_long(length):
    return 1 <= length <= 9


def length_class(length):
    for shortest, longest in LENGTH_CLASSES:
        if shortest <= length <= longest:
            return f"len{shortest}" if shortest == longest else f"len{shortest}_{longest}"
    raise ValueError(length)


def in_target(length):
    return 16 <= length <= 24


async def start(dut, name):
    env = Env(dut, SEEDS[name])
    await env.start()
    return env, random.Random(SEEDS[name] + 1)


def lookup_source(env, generator, picks):
    """picks() gives (vrf, address); rpf2 adds a source from the same picks."""

    def source():
        vrf, address = picks()
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, picks()[1], generator.randrange(4))

    return source


# -----------------------------------------------------------------------------
# Retire times
# -----------------------------------------------------------------------------


@dataclass
class Entry:
    command: object
    commit: int
    retire: int = None
    credit: str = ""

    @property
    def length(self):
        return self.command.length

    @property
    def long(self):
        return is_long(self.command.length)

    @property
    def took(self):
        return None if self.retire is None else self.retire - self.commit


class RetireWatch:
    """Retire times measured from the commit to the MERGES count that retires the entry.

    MERGES and DELTA_OCC are read back to back over APB, so a retirement is
    dated by the read that first counts it, a few cycles late at most. The
    counter does not name the entry, so a count is credited as below and each
    entry keeps how it was credited:

    exact    only one entry was pending, or as many as were counted
    newest   several short entries were pending; the newest is credited, which
             leaves the older ones pending longer, so their times are upper bounds
    held     a long entry was pending too and the LF1 charge of its VRF showed it
             still held pages that no pending short add can hold, so it had not
             retired
    released a long add whose charge showed such pages at the previous read no
             longer shows them, so the count is its own release at retirement
    assumed  as held, but the charge could not show it; the long entry is taken
             to retire after the shorts beside it

    Every command sent while the watch runs goes through send(), and no command
    is sent on a key that may still be pending, so every ok status takes a new
    entry and every entry retires exactly once.
    """

    def __init__(self, env):
        self.env = env
        self.lock = Lock()
        self.sent = []
        self.pending = []
        self.retired = []
        self.refused = []
        self.merges = None
        self.occupancy = 0
        self.peak = 0
        self.running = False
        self.task = None
        self.long_held = False

    # -------------------------------------------------------------------------
    # Access
    # -------------------------------------------------------------------------

    async def read(self, address):
        async with self.lock:
            value = await self.env.read(address)
            return value, self.env.apb_accesses[-1][0]

    async def write(self, address, data):
        async with self.lock:
            await self.env.write(address, data)

    async def send(self, command, expect=DECIDED):
        record = await self.env.send(command, expect=expect, wait=False)
        self.sent.append(record)
        return record

    async def run(self):
        self.merges = (await self.read(reg.MERGES))[0]
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def stop(self):
        self.running = False
        while self.task is not None and not self.task.done():
            await self.env.cycles(1)

    # -------------------------------------------------------------------------
    # Polling and credit
    # -------------------------------------------------------------------------

    async def _poll(self):
        while self.running:
            merges, cycle = await self.read(reg.MERGES)
            occupancy, _ = await self.read(reg.DELTA_OCC)
            held = None
            longs = [entry for entry in self.pending if entry.long and entry.command.is_set]
            if longs:
                vrf = longs[0].command.vrf
                held = (vrf, (await self.read(reg.pool_usage(vrf, LF1)))[0] >> 16)
            self._admit(cycle + 8)
            self._credit((merges - self.merges) & 0xFFFFFFFF, cycle, held)
            self.merges = merges
            self.occupancy = occupancy & 0x1FF
            self.peak = max(self.peak, self.occupancy)

    def _admit(self, before):
        waiting = []
        for record in self.sent:
            if record.status is None or record.status_cycle >= before:
                waiting.append(record)
            elif record.status.code == CODE_OK:
                self.pending.append(Entry(record.command, record.status_cycle))
            else:
                self.refused.append(record)
        self.sent = waiting

    def _credit(self, count, cycle, held):
        candidates = [entry for entry in self.pending if entry.commit < cycle]
        if count > len(candidates):
            self.env.error(f"MERGES counted {count} retirements with {len(candidates)} entries pending")
            count = len(candidates)
        long_held = False
        if held is not None:
            vrf, charge = held
            shorts = [entry for entry in self.pending if not entry.long and entry.command.vrf == vrf]
            long_held = charge > PAGE_WORDS[LF1] * sum(1 for entry in shorts if entry.command.is_set and entry.length)
        released = self.long_held and not long_held
        self.long_held = long_held
        exact = count == len(candidates)
        longs = [entry for entry in candidates if entry.long and entry.command.is_set]
        if count and released and longs and not exact:
            entry = min(longs, key=lambda item: item.commit)
            entry.credit = "released"
            entry.retire = cycle
            candidates.remove(entry)
            self.pending.remove(entry)
            self.retired.append(entry)
            count -= 1
        for _ in range(count):
            shorts = [entry for entry in candidates if not entry.long]
            if shorts:
                entry = max(shorts, key=lambda item: item.commit)
                if exact:
                    entry.credit = "exact"
                elif len(shorts) < len(candidates):
                    entry.credit = "held" if long_held else "assumed"
                else:
                    entry.credit = "newest"
            else:
                entry = min(candidates, key=lambda item: item.commit)
                entry.credit = "exact" if exact else "newest"
            entry.retire = cycle
            candidates.remove(entry)
            self.pending.remove(entry)
            self.retired.append(entry)

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------

    async def retired_all(self, seqs, limit=100000):
        begin = self.env.cycle
        while self.sent or any(entry.command.seq in seqs for entry in self.pending):
            if self.env.cycle - begin > limit:
                raise TestFailure(f"entries {sorted(seqs)} still pending after {limit} cycles")
            await self.env.cycles(16)

    def keys_pending(self):
        keys = {record.command.key for record in self.sent}
        return keys | {entry.command.key for entry in self.pending}

    async def drained(self, limit):
        begin = self.env.cycle
        while self.sent or self.pending or self.occupancy:
            if self.env.cycle - begin > limit:
                raise TestFailure(
                    f"{len(self.pending)} entries pending and DELTA_OCC {self.occupancy} after {limit} cycles"
                )
            await self.env.cycles(16)
        await self.env.cycles(64)
        if self.pending or self.occupancy:
            self.env.error(f"DELTA_OCC {self.occupancy} with {len(self.pending)} entries pending after draining")

    def check_target(self, entries, name):
        """Every /16 to /24 entry against the update target."""
        worst = None
        for entry in entries:
            if entry.retire is None or not in_target(entry.length):
                continue
            if worst is None or entry.took > worst.took:
                worst = entry
            if entry.took > UPDATE_LIMIT:
                self.env.error(
                    f"{name}: {entry.command} committed in cycle {entry.commit} retired {entry.took} cycles later "
                    f"(credit {entry.credit}), over {UPDATE_LIMIT}"
                )
        return worst

    def summary(self, entries):
        worst = {}
        credits = {}
        for entry in entries:
            if entry.retire is None:
                continue
            name = length_class(entry.length)
            worst[name] = max(worst.get(name, 0), entry.took)
            credits[entry.credit] = credits.get(entry.credit, 0) + 1
        return worst, credits


# -----------------------------------------------------------------------------
# Short entries committed during a long one
# -----------------------------------------------------------------------------


class ShortStream:
    """/16 to /24 adds and deletes, one command a period, in a fixed turn of kinds.

    The kinds are VRF 0 inside and outside the long entry's range, and VRF 1.
    A delete takes a route that the stream added or was given, once no command
    on it can still be pending.
    """

    KINDS = (
        ("add", 0, True),
        ("add", 1, None),
        ("delete", 0, True),
        ("add", 0, False),
        ("delete", 1, None),
        ("delete", 0, False),
    )

    def __init__(self, env, watch, generator, long_range, nh, given=()):
        self.env = env
        self.watch = watch
        self.generator = generator
        self.long_range = long_range
        self.nh = nh
        self.added = list(given)
        self.sent = 0
        self.turn = 0
        self.kinds = {}
        self.refused = {CODE_FULL: 0, CODE_QUOTA: 0}

    def inside(self, key):
        base, span = self.long_range
        return key[0] == 0 and (key[2] ^ base) & prefix_mask(span) == 0

    def _key(self, vrf, inside):
        base, span = self.long_range
        length = self.generator.randint(16, 24)
        while True:
            address = self.generator.getrandbits(32)
            if inside:
                address = (base & prefix_mask(span)) | (address & ~prefix_mask(span) & 0xFFFFFFFF)
            key = (vrf, length, address & prefix_mask(length))
            if inside is not None and self.inside(key) != inside:
                continue
            if key not in self.watch.keys_pending() and self.env.table.route(*key) is None:
                return key

    async def one(self):
        kind, vrf, inside = self.KINDS[self.turn % len(self.KINDS)]
        self.turn += 1
        pending = self.watch.keys_pending()
        settled = [
            key
            for key in self.added[:-2]
            if key[0] == vrf and key not in pending and (inside is None or self.inside(key) == inside)
        ]
        if kind == "delete" and settled:
            key = self.generator.choice(settled)
            self.added.remove(key)
            command = delete(*key)
        else:
            kind = "add"
            key = self._key(vrf, inside)
            self.nh += 1
            command = add(*key, self.nh)
            self.added.append(key)
        name = f"{kind} vrf {vrf}" + ("" if inside is None else " inside" if inside else " outside")
        self.kinds[name] = self.kinds.get(name, 0) + 1
        self.sent += 1
        return await self.watch.send(command)

    def refusals(self):
        return f"{self.refused[CODE_FULL]} full, {self.refused[CODE_QUOTA]} quota"

    async def during(self, until, period=PERIOD):
        """One command a period until until() holds; refused commands are counted and not sent again."""
        while not until():
            begin = self.env.cycle
            record = await self.one()
            while record.status is None and not until():
                await self.env.cycles(8)
            if record.status is not None and record.status.code != CODE_OK:
                self.refused[record.status.code] += 1
                if record.command.is_set:
                    self.added.remove(record.command.key)
                else:
                    self.added.append(record.command.key)
            while self.env.cycle - begin < period and not until():
                await self.env.cycles(16)


# -----------------------------------------------------------------------------
# 2. /4 and /1 adds over level-2 chunks
# -----------------------------------------------------------------------------


async def load_chunks(env, generator, blocks, nh, batch=16, budget=600000):
    """One /24 a /16 block, in batches that merge before the next, until the pools refuse."""
    placed = []
    begin = env.cycle
    for first in range(0, len(blocks), batch):
        routes = {(0, 24, block << 16 | generator.randrange(256) << 8): nh + first + index
                  for index, block in enumerate(blocks[first:first + batch])}
        records = await load(env, routes, expect=DECIDED)
        placed += [record.command.key for record in records if record.status.code == CODE_OK]
        await wait_merged(env, limit=200000)
        if all(record.status.code != CODE_OK for record in records) or env.cycle - begin > budget:
            break
    return placed


async def long_with_shorts(env, watch, stream, command, name):
    """One long entry, shorts at the sustained rate until it retires, then drain."""
    # Full is legal while the pool is near its end, so the long entry is sent again until it is taken
    first = len(watch.retired)
    for attempt in range(20):
        record = await watch.send(replace(command, seq=0))
        await env.wait_status(record.command.seq)
        if record.status.code == CODE_OK:
            command = record.command
            break
        env.log.info("%s: %s refused %s, sent again", name, record.command, record.status.name)
        await env.cycles(2000)
    if record.status.code != CODE_OK:
        raise TestFailure(f"{name}: {command} refused 20 times")

    def long_retired():
        return any(entry.command.seq == command.seq for entry in watch.retired[first:])

    await env.cycles(stream.generator.randrange(200, 1200))
    before = stream.sent
    await stream.during(long_retired)
    await watch.drained(limit=400000)
    entries = watch.retired[first:]
    long_entry = next(entry for entry in entries if entry.command.seq == command.seq)
    worst = watch.check_target(entries, name)
    worst_text = f"{worst.took} cycles ({worst.command}, credit {worst.credit})" if worst else "none"
    env.log.info(
        "%s: %s retired %d cycles after its commit (credit %s), %d shorts sent during it (%s), "
        "worst /16 to /24 retire %s",
        name,
        command,
        long_entry.took,
        long_entry.credit,
        stream.sent - before,
        stream.refusals(),
        worst_text,
    )
    env.log.info("%s: kinds of short commands %s", name, stream.kinds)
    if stream.sent == before:
        env.error(f"{name}: no short command was sent while the long entry merged")
    return entries


async def long_over_chunks(dut, most=1024):
    env, generator = await start(dut, "long_over_chunks")

    # LF1 room kept for the hold of the /1 (32 pages and the reserve page) and for VRF 1
    lf1_room = 33 * PAGE_WORDS[LF1] + 96
    for pool, room in ((LF1, lf1_room), (C2, 32), (LF2, 256)):
        await env.write(reg.pool_limit(0, pool), (env.map.pool_words[pool] - room) << 16)
    blocks = generator.sample(range(0x1000, 0x2000), most)
    begin = env.cycle
    placed = await load_chunks(env, generator, blocks, nh=2000)
    used = [(await env.read(reg.pool_usage(0, pool))) & 0xFFFF for pool in range(NUM_POOLS)]
    env.log.info("%d /24 chunks under 16.0.0.0/4 in %d cycles, VRF 0 uses %s", len(placed), env.cycle - begin, used)
    if len(placed) < 64:
        env.error(f"only {len(placed)} /24 chunks placed under 16.0.0.0/4")
    for pool in range(NUM_POOLS):
        await env.write(reg.pool_limit(0, pool), env.map[reg.pool_limit(0, pool)].reset)

    # Routes for the short deletes in VRF 1 and in VRF 0 outside both long ranges
    others = {}
    while len(others) < 24:
        vrf = 1 if len(others) < 16 else 0
        length = generator.randint(16, 24)
        address = generator.getrandbits(32) | (0x80000000 if vrf == 0 else 0)
        others[(vrf, length, address & prefix_mask(length))] = 2800 + len(others)
    await load(env, others, expect=DECIDED)
    await wait_merged(env, limit=200000)

    chunk_addresses = [prefix | generator.randrange(256) for (_, _, prefix) in placed]

    def picks():
        draw = generator.random()
        if draw < 0.4:
            return (0, generator.choice(chunk_addresses))
        if draw < 0.7:
            return (0, generator.getrandbits(32))
        if draw < 0.85:
            return (0, 0x10000000 | generator.getrandbits(28))
        return (1, generator.getrandbits(32))

    all_ports(env, lookup_source(env, generator, picks))
    await env.cycles(300)
    watch = RetireWatch(env)
    await watch.run()

    # The /1 goes first, because its 32-page hold fits only beside the chunks, not beside its own segments
    given = generator.sample(placed, 16) + list(others)
    stream = ShortStream(env, watch, generator, (0x00000000, 1), nh=3000, given=given)
    slash1 = await long_with_shorts(env, watch, stream, add(0, 1, 0x00000000, 2901), "/1")
    given = [key for key in placed + list(others) if env.table.route(*key) is not None]
    stream = ShortStream(env, watch, generator, (0x10000000, 4), nh=5000, given=generator.sample(given, 24))
    slash4 = await long_with_shorts(env, watch, stream, add(0, 4, 0x10000000, 2900), "/4")
    await watch.drained(limit=200000)
    await watch.stop()
    worst, credits = watch.summary(slash4 + slash1)
    env.log.info("long over %d chunks: worst retire per class %s, credits %s", len(placed), worst, credits)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 3. A /1 in progress with short entries of every other VRF
# -----------------------------------------------------------------------------


def full_groups(first_group, groups, vrf=0):
    """/24 routes under every /16 of whole level-1 groups (a group is a /10)."""
    keys = []
    for group in range(first_group, first_group + groups):
        for position in range(64):
            block = group << 6 | position
            keys.append((vrf, 24, block << 16 | (position * 7 % 256) << 8))
    return keys


def heavy_slash17(base, vrf=1):
    """A /16 whose level-2 segment is full, with a level-3 chunk under each /24 of its lower half."""
    keys = [(vrf, 25, base | index << 8) for index in range(128)]
    keys += [(vrf, 24, base | index << 8) for index in range(128, 256)]
    return keys


async def long_with_vrf_burst(dut, rounds=6, sustained_limit=60):
    env, generator = await start(dut, "long_with_vrf_burst")
    heavy = 0x0A0B0000
    chunks = full_groups(0x040, 4)
    routes = {key: 4000 + index for index, key in enumerate(chunks)}
    routes.update({key: 5000 + index % 2 for index, key in enumerate(heavy_slash17(heavy))})
    begin = env.cycle
    items = list(routes.items())
    for first in range(0, len(items), 16):
        await load(env, dict(items[first:first + 16]))
        await wait_merged(env, limit=200000)
    env.log.info("%d routes loaded in %d cycles: 4 level-1 groups of 64 chunks in VRF 0, a full /16 in VRF 1",
                 len(routes), env.cycle - begin)

    chunk_addresses = [prefix | generator.randrange(256) for (_, _, prefix) in chunks]

    def picks():
        draw = generator.random()
        if draw < 0.35:
            return (0, generator.choice(chunk_addresses))
        if draw < 0.55:
            return (0, generator.getrandbits(32))
        return (1, heavy | generator.getrandbits(16))

    all_ports(env, lookup_source(env, generator, picks))
    await env.cycles(300)
    watch = RetireWatch(env)
    await watch.run()
    slash17 = (1, 17, heavy)

    # The reduced build has one other VRF, so a burst is one /17 in VRF 1, then with a VRF 0 /24 beside it
    long_command = add(0, 1, 0x00000000, 4900)
    await watch.send(long_command, expect=OK_ONLY)
    await env.wait_status(long_command.seq)
    bursts = []
    nh = 5100
    for round_index in range(rounds):
        await env.cycles(generator.randrange(300, 3000))
        nh += 1
        command = add(*slash17, nh) if round_index % 2 == 0 else delete(*slash17)
        group = [await watch.send(command)]
        if round_index >= rounds // 2:
            key = (0, 24, (0x0400 + generator.randrange(256)) << 16 | generator.randrange(256) << 8)
            if env.table.route(*key) is None and key not in watch.keys_pending():
                group.append(await watch.send(add(*key, nh)))
        bursts.append(group)
        while any(record.status is None for record in group):
            await env.cycles(8)
        for record in group:
            if record.status.code != CODE_OK:
                env.log.info("burst: %s refused %s", record.command, record.status.name)
        seqs = {record.command.seq for record in group if record.status.code == CODE_OK}
        await watch.retired_all(seqs)
        if any(entry.command.seq == long_command.seq for entry in watch.retired):
            break
    burst_seqs = {record.command.seq for group in bursts for record in group}
    burst_entries = [entry for entry in watch.retired if entry.command.seq in burst_seqs]
    if not any(entry.command.seq == long_command.seq for entry in watch.pending):
        env.error(f"the /1 retired during the bursts, so only {len(burst_entries)} shorts met it")
    worst = watch.check_target(burst_entries, "VRF burst")
    for entry in burst_entries:
        env.log.info("burst: %s retired %d cycles after its commit (credit %s)", entry.command, entry.took, entry.credit)
    env.log.info(
        "VRF burst during the /1: worst retire %s of %d shorts",
        f"{worst.took} cycles ({worst.command}, credit {worst.credit})" if worst else "none",
        len(burst_entries),
    )

    # Sustained rate: the heavy /17 in turn with other shorts, one command a period, while long entries run
    stream = ShortStream(env, watch, generator, (0x00000000, 1), nh=6000)
    first = len(watch.retired)
    sent = 0
    heavy_present = env.table.route(*slash17) is not None
    long_commands = [long_command, delete(0, 1, 0x00000000)]
    long_index = 0
    while sent < sustained_limit:
        if not any(entry.long for entry in watch.pending) and not any(
            record.command.length < 10 for record in watch.sent
        ):
            long_index += 1
            if long_index >= len(long_commands):
                break
            record = await watch.send(long_commands[long_index], expect=OK_ONLY)
            await env.wait_status(record.command.seq)
        begin = env.cycle
        if sent % 3 == 0 and slash17 not in watch.keys_pending():
            nh += 1
            command = delete(*slash17) if heavy_present else add(*slash17, nh)
            record = await watch.send(command)
        else:
            record = await stream.one()
        sent += 1
        await env.wait_status(record.command.seq)
        if record.status.code != CODE_OK:
            stream.refused[record.status.code] += 1
            if record.command.key in stream.added and record.command.is_set:
                stream.added.remove(record.command.key)
        elif record.command.key == slash17:
            heavy_present = record.command.is_set
        while env.cycle - begin < PERIOD:
            await env.cycles(16)
    await watch.drained(limit=400000)
    await watch.stop()
    entries = watch.retired[first:]
    worst = watch.check_target(entries, "sustained beside a long entry")
    summary, credits = watch.summary(entries)
    env.log.info(
        "sustained beside long entries: %d commands (%s), worst /16 to /24 retire %s, per class %s, credits %s",
        sent,
        stream.refusals(),
        f"{worst.took} cycles ({worst.command}, credit {worst.credit})" if worst else "none",
        summary,
        credits,
    )
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 4. Sustained churn at full lookup load
# -----------------------------------------------------------------------------


async def sustained_churn(dut, commands=CHURN_COMMANDS, base_routes=120):
    env, generator = await start(dut, "sustained_churn")
    churner = Churn("churn", vrfs=tuple(range(env.num_vrf)))
    churner.generator = random.Random(SEEDS["sustained_churn"])
    churner.sites = {vrf: Sites(churner.generator) for vrf in churner.vrfs}
    base = {}
    for vrf in churner.vrfs:
        table, sites = enterprise_table("churn", vrf, base_routes, generator=churner.generator)
        churner.sites[vrf] = sites
        base.update(table)
    await load(env, base, expect=DECIDED)
    await wait_merged(env, limit=200000)

    def picks():
        vrf = generator.randrange(env.num_vrf)
        return (vrf, churner.address(vrf))

    all_ports(env, lookup_source(env, generator, picks))
    await env.cycles(300)
    await env.write(reg.DELTA_PEAK, 0)
    watch = RetireWatch(env)
    await watch.run()

    # A refused command is sent again in the next period in place of a new one
    begin = env.cycle
    retry = None
    counts = {"sent": 0, "retried": 0, "full": 0, "quota": 0}
    while counts["sent"] < commands:
        slot = env.cycle
        if retry is not None:
            command = replace(retry, seq=0)
            counts["retried"] += 1
        else:
            while True:
                kind, key, nh = churner.pick(set(env.table.active()))
                if key not in watch.keys_pending():
                    break
            command = add(*key, nh) if kind == "set" else delete(*key)
        record = await watch.send(command, expect=DECIDED)
        counts["sent"] += 1
        await env.wait_status(record.command.seq)
        retry = None
        if record.status.code != CODE_OK:
            counts["full" if record.status.code == CODE_FULL else "quota"] += 1
            env.log.info("%s refused %s in cycle %d", record.command, record.status.name, record.status_cycle)
            retry = record.command
        if counts["sent"] % 50 == 0:
            env.log.info("sustained churn: %d commands sent, DELTA_OCC peak %d so far", counts["sent"], watch.peak)
        while env.cycle - slot < PERIOD:
            await env.cycles(16)
    span = env.cycle - begin
    await watch.drained(limit=200000)
    await watch.stop()
    peak = await env.read(reg.DELTA_PEAK) & 0x1FF
    worst, credits = watch.summary(watch.retired)
    target = watch.check_target(watch.retired, "sustained churn")
    refusals = counts["full"] + counts["quota"]
    if refusals:
        env.error(
            f"sustained churn: {refusals} of {counts['sent']} commands refused "
            f"({counts['full']} full, {counts['quota']} quota) at one command every {PERIOD} cycles"
        )
    if peak < watch.peak:
        env.error(f"DELTA_PEAK reads {peak}, DELTA_OCC was seen at {watch.peak}")
    results = sum(state.results for state in env.port)
    fields = [
        f"commands={counts['sent']}",
        f"cycles={span}",
        f"ok={len(watch.retired)}",
        f"full={counts['full']}",
        f"quota={counts['quota']}",
        f"retried={counts['retried']}",
        f"peak_occupancy={max(peak, watch.peak)}",
    ]
    fields += [f"worst_{name}={worst.get(name, 'none')}" for name in (length_class(low) for low, _ in LENGTH_CLASSES)]
    fields += [f"credit_{name}={count}" for name, count in sorted(credits.items())]
    fields += [f"lookups={results}"]
    env.log.info("sustained-summary %s", " ".join(fields))
    if target is not None:
        env.log.info("worst /16 to /24: %s committed in cycle %d, credit %s", target.command, target.commit, target.credit)
    await env.drain_lookups()
    env.check()


# -----------------------------------------------------------------------------
# 5. Lookup share while a long merge asks for every slot
# -----------------------------------------------------------------------------


# Long entry over full level-1 groups of chunks: a /6 is 16 groups of 64 /16s
SHARE_LONG       = (6, 0x40000000)
SHARE_STEP       = 64
SHARE_LEAD       = 250
SHARE_WINDOW     = 500
SHARE_EMPTY_SPAN = 3000


def share_floors(share, slots, pair):
    """Floors of the lookup share and of the merge share in a window of slots cycles.

    The merge engine earns at most one slot every N cycles and holds at most one,
    so lookups lose at most slots/N + 1 slots, plus one for the earn counter's
    phase and one for an rpf2 pair that straddles the window's first edge.
    While it has work in every cycle it takes at least slots/N - 2 slots, one
    token being lost at each edge. Each step boundary can lose one more token.
    A step over a full group writes 64 chunk covers, one per merge slot, so with
    every port saturated it lasts at least 63 N cycles. A pair straddling the
    last edge costs one more slot in rpf2.
    """
    edge = pair - 1
    lookup = (share - 1) / share - (2 + edge) / slots
    boundaries = slots // ((SHARE_STEP - 1) * share) + 1
    merge = 1 / share - (2 + boundaries + edge) / slots
    return lookup, merge, boundaries


class ShareWindows:
    def __init__(self, env):
        self.env = env
        self.pair = 2 if env.rpf else 1
        self.windows = []

    async def measure(self, name, share, slots, pending_since, merge_checked):
        """Lookup and other slots over one window, and whether the entry stayed pending across it."""
        env = self.env
        merges = await env.read(reg.MERGES)
        occupancy = await env.read(reg.DELTA_OCC) & 0x1FF
        begin = env.cycle
        await env.cycles(slots)
        end = env.cycle
        merges_after = await env.read(reg.MERGES)
        occupancy_after = await env.read(reg.DELTA_OCC) & 0x1FF

        # Accepts are dated by their results, so every result of the window must be in
        await env.cycles(LATENCY + 4)
        accepted = sum(1 for state in env.port for accept in state.accepts if begin <= accept < end)
        lookup_share = accepted * self.pair / slots
        other_share = 1 - lookup_share
        lookup_floor, merge_floor, boundaries = share_floors(share, slots, self.pair)
        pending = (
            merges_after == merges
            and occupancy == 1
            and occupancy_after == 1
            and merges == pending_since
        )
        if not merge_checked:
            merge_floor = None
        window = dict(name=name, share=share, slots=slots, begin=begin, lookup=lookup_share,
                      other=other_share, lookup_floor=lookup_floor, merge_floor=merge_floor,
                      boundaries=boundaries, pending=pending)
        self.windows.append(window)
        floor_text = "not checked" if merge_floor is None else f"floor {merge_floor:.4f}, {boundaries} step boundaries"
        env.log.info(
            "%s at MERGE_SHARE %d, cycles %d to %d: lookups %.4f (floor %.4f), other slots %.4f (merge %s), "
            "MERGES %d to %d, DELTA_OCC %d to %d",
            name, share, begin, end, lookup_share, lookup_floor, other_share, floor_text,
            merges, merges_after, occupancy, occupancy_after,
        )
        if lookup_share < lookup_floor:
            env.error(f"{name} at MERGE_SHARE {share}: lookups kept {lookup_share:.4f} of {slots} slots, "
                      f"under (N-1)/N less {(share - 1) / share - lookup_floor:.4f}")
        return window

    def summary(self):
        fields = [f"build={self.env.build}"]
        for index, window in enumerate(self.windows):
            floor = "none" if window["merge_floor"] is None else f"{window['merge_floor']:.4f}"
            fields.append(
                f"w{index}_{window['name']}_n{window['share']}="
                f"{window['lookup']:.4f}/{window['other']:.4f}/{floor}"
            )
        return " ".join(fields)


async def share_long_pass(env, windows, command, share, name):
    """One long command at MERGE_SHARE share, with a window inside its chunk covers."""
    merges = await env.read(reg.MERGES)
    await env.write(reg.MERGE_SHARE, share)
    await env.send(command, expect=OK_ONLY)
    await env.cycles(SHARE_LEAD * share)
    window = await windows.measure(name, share, SHARE_WINDOW * share, merges, merge_checked=True)
    if not window["pending"]:
        env.error(f"{name} at MERGE_SHARE {share}: {command} was not pending across the window")
    elif window["other"] < window["merge_floor"]:
        env.error(
            f"{name} at MERGE_SHARE {share}: with {command} rewriting chunk covers, lookups took "
            f"{window['lookup']:.4f} of {window['slots']} slots, leaving {window['other']:.4f}, under "
            f"1/N = {1 / share:.4f} less {1 / share - window['merge_floor']:.4f}"
        )
    await wait_merged(env, limit=400000)


async def share_in_long_merge(dut):
    env, generator = await start(dut, "share_in_long_merge")
    windows = ShareWindows(env)

    # A /1 on an empty table
    def random_picks():
        return (generator.randrange(env.num_vrf), generator.getrandbits(32))

    all_ports(env, lookup_source(env, generator, random_picks))
    await env.cycles(200)
    merges = await env.read(reg.MERGES)
    slash1 = add(0, 1, 0x00000000, 7001)
    await env.send(slash1, expect=OK_ONLY)
    await env.cycles(400)
    for share in (8, 4, 16, 8):
        await env.write(reg.MERGE_SHARE, share)
        await env.cycles(100)
        # The merge share is only measured here. A /1 on an empty table mostly waits for its own read
        # data and the allocator, which is not work under the arbitration rules (Chinle-LPM Interface
        # Specification, section 4.3), so the engine may take fewer than one slot in N.
        window = await windows.measure("empty_slash1", share, SHARE_EMPTY_SPAN, merges, merge_checked=False)
        if not window["pending"]:
            env.error(f"MERGE_SHARE {share}: {slash1} was not pending across the window")

    # The /1 leaves without lookups, so that the chunks go in on an empty table
    await env.drain_lookups()
    await env.write(reg.MERGE_SHARE, 8)
    await wait_merged(env, limit=400000)
    await env.send(delete(0, 1, 0x00000000), expect=OK_ONLY)
    await wait_merged(env, limit=400000)

    # Full groups first, so that the last group is the only partial one
    length, base = SHARE_LONG
    first_block = base >> 16
    blocks = list(range(first_block, first_block + (1 << (16 - length))))
    begin = env.cycle
    placed = await load_chunks(env, generator, blocks, nh=4000)
    # Every step that can begin before a window ends must rewrite a full group of covers
    groups = [0] * (len(blocks) // SHARE_STEP)
    for _, _, prefix in placed:
        groups[((prefix >> 16) - first_block) // SHARE_STEP] += 1
    full = next((index for index, count in enumerate(groups) if count < SHARE_STEP), len(groups))
    needed = (SHARE_LEAD + SHARE_WINDOW) // (SHARE_STEP - 1) + 2
    env.log.info("%d /24 chunks under %s/%d in %d cycles, chunks per group %s", len(placed),
                 format_address(base), length, env.cycle - begin, groups)
    if full < needed:
        env.error(f"{full} leading full level-1 groups of chunks under {format_address(base)}/{length}, "
                  f"{needed} needed")
    chunk_addresses = [prefix | generator.randrange(256) for (_, _, prefix) in placed]

    def chunk_picks():
        if generator.random() < 0.5 and chunk_addresses:
            return (0, generator.choice(chunk_addresses))
        return random_picks()

    all_ports(env, lookup_source(env, generator, chunk_picks))
    await env.cycles(200)
    long_add = add(0, length, base, 7002)
    long_delete = delete(0, length, base)
    for command, share, name in ((long_add, 8, "add"), (long_delete, 4, "delete"),
                                 (replace(long_add, seq=0), 16, "add"), (replace(long_delete, seq=0), 8, "delete")):
        await share_long_pass(env, windows, command, share, f"{name}_slash{length}")

    env.log.info("share-summary %s", windows.summary())
    await env.write(reg.MERGE_SHARE, 8)
    await env.drain_lookups()
    env.check()
