# =============================================================================
# chn_ecmp_env.py : ECMP resolver testbench, monitors and scoreboard
# =============================================================================

import logging
import os
import random
from collections import deque
from dataclasses import dataclass

from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamFrame

from chn_env import Env, PackedPorts, Pins, PortState, TestFailure, read_bit, read_word
from chn_ecmp_model import RegisterMap, Registers, Resolver, Status, code_name
from chn_ecmp_model import registers as reg
from chn_ecmp_model.commands import GROUP_SELECT, GROUPS

PORTS         = 4
LATENCY       = 12
LATENCY_LIMIT = 16
ISSUE_DELAY   = 2
CREDITS       = 32
QUEUE_DEPTH   = 8
PORT_QUEUE    = 8
INIT_LIMIT    = 1200
READY_AFTER   = 2
RESET_DELAY   = 2
LOOKUP_WATCH  = 3000
STATUS_WATCH  = 200000
ERROR_LIMIT   = int(os.environ.get("CHN_ERROR_LIMIT", "40"))

NH_MASK   = (1 << 14) - 1
HASH_MASK = (1 << 16) - 1


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------


@dataclass
class Lookup:
    port: int
    nh: int
    hash: int
    tag: int = 0
    transfer: int = -1
    accept: int = -1
    seen: tuple = None


@dataclass
class CommandRecord:
    command: object
    beats: int = 1
    expect: tuple = None
    queued: int = -1
    transfer: int = -1
    entry: object = None
    status: Status = None
    status_cycle: int = -1
    offered: int = -1


@dataclass
class EcmpPortState(PortState):
    resolved: int = 0
    unresolved: int = 0
    first_ready: int = None


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------


class EcmpEnv(Env):
    """The LPM testbench's generic steps, on the resolver's ports and model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.ecmp")
        self.map = RegisterMap()
        self.ports = PORTS

        self.cycle = 0
        self.cycle_limit = None
        self.errors = []
        self.in_reset = True
        self.ready_cycle = None
        self.reset_release = None
        self.cmd_first_ready = None
        self.check_init_time = True
        self.next_seq = 1
        self.keep_results = False
        self.kept = []
        self._reset_model()

        self.pins = Pins(dut)
        self.edge = RisingEdge(dut.clk)
        self.req_valid = PackedPorts(dut.lookup_req_valid, PORTS, 1)
        self.req_nh = PackedPorts(dut.lookup_req_nh, PORTS, 14)
        self.req_hash = PackedPorts(dut.lookup_req_hash, PORTS, 16)
        self.req_tag = PackedPorts(dut.lookup_req_tag, PORTS, 8)
        self.credit = PackedPorts(dut.lookup_credit_return, PORTS, 1)
        self.req_ready = PackedPorts(dut.lookup_req_ready, PORTS, 1)
        self.rsp_valid = PackedPorts(dut.lookup_rsp_valid, PORTS, 1)
        self.rsp_resolved = PackedPorts(dut.lookup_rsp_resolved, PORTS, 1)
        self.rsp_group = PackedPorts(dut.lookup_rsp_group, PORTS, 1)
        self.rsp_nh = PackedPorts(dut.lookup_rsp_nh, PORTS, 14)
        self.rsp_tag = PackedPorts(dut.lookup_rsp_tag, PORTS, 8)
        self.drive_groups = [self.req_valid, self.req_nh, self.req_hash, self.req_tag, self.credit]
        self.port = [EcmpPortState() for _ in range(PORTS)]

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, reset_cycles=8, wait_ready=True, cycle_limit=None):
        self.cycle_limit = cycle_limit
        await super().start(reset_cycles, wait_ready)

    def _reset_model(self):
        self.model = Resolver()
        self.registers = Registers(self.map)
        self.records = {}
        self.outstanding = set()
        self.order = deque()
        self.cmd_beats = []
        self.apb_accesses = []
        self.sts_valid_seen = False

    async def until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await self.edge
            if self.cycle - start > limit:
                raise TestFailure(f"{what} not seen within {limit} cycles")

    def figure(self, text, *arguments):
        """A measured figure, on a line of its own that starts with 'figure:'."""
        self.log.info("figure: " + text, *arguments)

    # -------------------------------------------------------------------------
    # Lookup traffic
    # -------------------------------------------------------------------------

    @property
    def group_base(self):
        return self.registers.values[reg.GROUP_BASE]

    def group_nh(self, group):
        return self.group_base | group

    def all_ports(self, source, valid_rate=1.0, credit_rate=1.0):
        for port in range(PORTS):
            self.traffic(port, source, valid_rate, credit_rate)

    def mixed_source(self, generator, groups, pass_rate=0.2):
        """Random hashes over the named groups, with pass-through next hops."""
        groups = list(groups)

        def source():
            if not groups or generator.random() < pass_rate:
                return (self.pass_through_nh(generator), generator.getrandbits(16))
            return (self.group_nh(generator.choice(groups)), generator.getrandbits(16))

        return source

    def pass_through_nh(self, generator):
        while True:
            nh = generator.getrandbits(14)
            if nh >> GROUP_SELECT != self.group_base >> GROUP_SELECT:
                return nh

    async def read_group(self, group, buckets, spread=True):
        """Every bucket of a group through lookups, after all commands are answered.

        Returns the member seen in each bucket, None where the result is
        unresolved. Every result is also checked against the model.
        """
        saved = [(state.source, state.valid_rate, state.credit_rate) for state in self.port]
        await self.drain_lookups()
        hashes = deque(range(buckets))
        nh = self.group_nh(group)
        generator = self.rng

        def source():
            if not hashes:
                return None
            bucket = hashes.popleft()
            high = generator.randrange(HASH_MASK // buckets + 1) if spread else 0
            return (nh, bucket + high * buckets)

        self.keep_results = True
        self.all_ports(source)
        await self.until(lambda: not hashes, LOOKUP_WATCH + buckets, "the end of a group read")
        await self.drain_lookups()
        self.keep_results = False
        for state, (old_source, valid_rate, credit_rate) in zip(self.port, saved):
            state.source, state.valid_rate, state.credit_rate = old_source, valid_rate, credit_rate
        lookups = self.kept
        self.kept = []
        seen = [None] * buckets
        for lookup in lookups:
            if lookup.nh == nh:
                resolved, _, member = lookup.seen
                seen[lookup.hash % buckets] = member if resolved else None
        return seen

    def _next_offer(self, port, state):
        if state.source is None or (state.valid_rate < 1.0 and self.rng.random() >= state.valid_rate):
            return None
        item = state.source()
        if item is None:
            return None
        lookup = Lookup(port, item[0] & NH_MASK, item[1] & HASH_MASK, tag=state.tag)
        state.tag = (state.tag + 1) & 0xFF
        return lookup

    def _drive(self):
        for port, state in enumerate(self.port):
            if state.offer is None:
                state.offer = self._next_offer(port, state)
            offer = state.offer
            if offer is not None:
                self.req_valid.shadow[port] = 1
                self.req_nh.shadow[port] = offer.nh
                self.req_hash.shadow[port] = offer.hash
                self.req_tag.shadow[port] = offer.tag
            else:
                self.req_valid.shadow[port] = 0
            give = state.owed > 0 and (state.credit_rate >= 1.0 or self.rng.random() < state.credit_rate)
            self.credit.shadow[port] = int(give)
            if give:
                state.owed -= 1
                state.returns.append(self.cycle)
        for group in self.drive_groups:
            group.drive()
        if self.cycle % 16 == 0:
            self.dut.apb_pprot.value = self.rng.randrange(8)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    async def send(self, command, expect=None, beats=1, wait=True, seq=None):
        """Queue one command frame; its status is checked against the model."""
        command.seq = self.next_seq if seq is None else seq
        if seq is None:
            self.next_seq = (self.next_seq + 1) & 0xFFFF or 1
        record = CommandRecord(command, beats=beats, expect=expect, queued=self.cycle)
        self.order.append(record)
        data = command.to_bytes()
        for beat in range(1, beats):
            data += (command.encode() ^ (beat << 16)).to_bytes(16, "little")
        self.cmd.send_nowait(AxiStreamFrame(data))
        if wait:
            await self.wait_status(record)
        return record

    async def wait_status(self, record, limit=STATUS_WATCH):
        await self.until(lambda: record.status is not None, limit, f"status of {record.command}")
        return record.status

    async def drain_commands(self, limit=STATUS_WATCH):
        await self.until(lambda: not self.order and self.model.pending == 0, limit, "every status")

    async def settle(self):
        """All commands answered and their effect in force."""
        await self.drain_commands()
        await self.cycles(2)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def write(self, address, data, strobe=0xF, error=None):
        if error is None:
            error = self.map.refused(address, data, strobe, self.registers.values.get(address & ~3, 0))
        await self.apb.write(address, data, strb=strobe)
        self._check_response(address, True, error)

    async def manual_access(self, address, write=False, data=0, strobe=0xF):
        """One APB access driven by hand, its setup phase in the current cycle.

        Returns (pready, pslverr, prdata) of the access phase.
        """
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await ReadOnly()
        seen = (read_bit(dut.apb_pready), read_bit(dut.apb_pslverr), read_word(dut.apb_prdata)[0])
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return seen

    async def check_counters(self):
        """Every counter against the events the testbench saw, at a quiet point."""
        for port, state in enumerate(self.port):
            await self.expect_register(reg.lookups(port), state.results)
        await self.expect_register(reg.RESOLVED, sum(state.resolved for state in self.port))
        await self.expect_register(reg.UNRESOLVED, sum(state.unresolved for state in self.port))
        for code, count in enumerate(self.model.status_counts):
            await self.expect_register(reg.sts_count(code), count)
        await self.expect_register(reg.REWRITES, self.model.rewrites)
        await self.check_occupancy()

    async def check_occupancy(self):
        await self.expect_register(reg.FREE_BUCKETS, self.model.tables.free_buckets)
        await self.expect_register(reg.GROUPS, self.model.tables.active_groups)

    async def expect_register(self, address, expected, mask=None):
        mask = self.map[address].mask if mask is None else mask
        seen = await self.read(address)
        if seen & mask != expected & mask:
            self.error(f"{self.map.name(address)} reads {seen & mask}, expected {expected & mask}")
        return seen

    def clear_counts(self):
        """Forget the counted events, after every counter was written."""
        for state in self.port:
            state.results = state.resolved = state.unresolved = 0
        self.model.status_counts = [0] * len(self.model.status_counts)
        self.model.rewrites = 0

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def _run(self):
        read_only = ReadOnly()
        while True:
            await self.edge
            self.cycle += 1
            if self.cycle_limit is not None and self.cycle > self.cycle_limit:
                head = self.order[0] if self.order else None
                if head is not None:
                    self.log.error("oldest command without status: %s, transferred in %d", head.command, head.transfer)
                self.error(f"watchdog: the test ran past {self.cycle_limit} cycles")
                raise TestFailure(f"watchdog: the test ran past {self.cycle_limit} cycles")
            self._drive()
            await read_only
            self._sample()

    def _sample(self):
        dut = self.dut
        if read_bit(self.pins.rst_n) == 0:
            if not self.in_reset:
                self._enter_reset()
            self._check_quiet("while rst_n is low")
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_release = self.cycle
            self.ready_cycle = None
            self.cmd_first_ready = None

        ready = self.req_ready.read()
        cmd_ready = read_bit(self.pins.cmd_tready)
        if self.req_ready.unknown or cmd_ready is None:
            self.error("lookup_req_ready or cmd_tready is unknown out of reset")
        if self.ready_cycle is None:
            if any(ready) or cmd_ready:
                self.ready_cycle = self.cycle
                took = self.cycle - self.reset_release
                if took > INIT_LIMIT + RESET_DELAY + READY_AFTER and self.check_init_time:
                    self.error(f"ports ready {took} cycles after reset")
            else:
                self._check_quiet("during initialization")
                self._sample_apb()
                return

        self._first_ready(ready, cmd_ready)
        self._sample_lookups(ready)
        self._sample_results()
        self._sample_commands(cmd_ready)
        self._sample_status()
        self._sample_apb()

    def _first_ready(self, ready, cmd_ready):
        if self.cycle > self.ready_cycle + READY_AFTER:
            return
        for port, state in enumerate(self.port):
            if ready[port] and state.first_ready is None:
                state.first_ready = self.cycle
                state.transfer_at_ready = state.offer is not None
        if cmd_ready and self.cmd_first_ready is None:
            self.cmd_first_ready = self.cycle
        if self.cycle == self.ready_cycle + READY_AFTER:
            late = [port for port, state in enumerate(self.port) if state.first_ready is None]
            if late or self.cmd_first_ready is None:
                self.error(f"ports not ready {READY_AFTER} cycles after the first (lookup ports {late} late, "
                           f"command ready in {self.cmd_first_ready})")

    def _enter_reset(self):
        for record in self.order:
            record.status = Status(record.command.seq, -1)
        for state in self.port:
            state.resolved = state.unresolved = 0
            state.first_ready = None
        super()._enter_reset()

    # -------------------------------------------------------------------------
    # Lookup monitor and scoreboard
    # -------------------------------------------------------------------------

    def _sample_results(self):
        valid = self.rsp_valid.read()
        if self.rsp_valid.unknown:
            self.error("lookup_rsp_valid is unknown out of reset")
        if not any(valid):
            return
        resolved = self.rsp_resolved.read()
        group = self.rsp_group.read()
        nh = self.rsp_nh.read()
        tag = self.rsp_tag.read()
        for vector in (self.rsp_resolved, self.rsp_group, self.rsp_nh, self.rsp_tag):
            if vector.unknown:
                for port in unknown_ports(vector):
                    if valid[port]:
                        self.error(f"port {port}: a result has unknown bits")
        accept = self.cycle - LATENCY
        for port, state in enumerate(self.port):
            if not valid[port]:
                continue
            if not state.pending:
                self.error(f"port {port}: result with no request outstanding")
                continue
            lookup = state.pending.popleft()
            lookup.accept = accept
            state.results += 1
            self._check_timing(port, state, lookup, accept)
            if tag[port] != lookup.tag:
                self.error(f"port {port}: tag {tag[port]} where {lookup.tag} was next in order")
            seen = (resolved[port], group[port], nh[port])
            lookup.seen = seen
            allowed = self.model.results(lookup.nh, lookup.hash, accept)
            if seen not in allowed:
                expected = " or ".join(format_result(item) for item in sorted(allowed))
                self.error(
                    f"port {port}: nh {lookup.nh} hash 0x{lookup.hash:04x} accepted {accept}: "
                    f"seen {format_result(seen)}, expected {expected}"
                )
            if group[port]:
                if resolved[port]:
                    state.resolved += 1
                else:
                    state.unresolved += 1
            state.owed += 1
            if self.keep_results:
                self.kept.append(lookup)

    def _check_timing(self, port, state, lookup, accept):
        if accept < lookup.transfer + ISSUE_DELAY:
            self.error(f"port {port}: result {self.cycle - lookup.transfer} cycles after the transfer")
        super()._check_timing(port, state, lookup, accept)

    # -------------------------------------------------------------------------
    # Command and status monitors
    # -------------------------------------------------------------------------

    def _sample_commands(self, cmd_ready):
        if not cmd_ready or not read_bit(self.pins.cmd_tvalid):
            return
        word, unknown = read_word(self.dut.cmd_tdata)
        last = read_bit(self.dut.cmd_tlast)
        self.cmd_beats.append(word)
        if last:
            beats = self.cmd_beats
            self.cmd_beats = []
            if len(beats) > 1:
                return
        elif len(self.cmd_beats) == 1:
            # The frame is malformed from its first beat on, and may be answered before its last
            beats = self.cmd_beats + [None]
        else:
            return
        entry = self.model.transfer(self.cycle, beats)
        record = next((item for item in self.order if item.transfer < 0), None)
        if record is None or record.command.seq != entry.command.seq:
            self.error(f"command frame with seq {entry.command.seq} was not sent by the testbench")
            return
        record.transfer = self.cycle
        record.entry = entry

    def _sample_status(self):
        dut = self.dut
        valid = read_bit(self.pins.sts_tvalid)
        if valid and not self.sts_valid_seen:
            head = next(iter(self.order), None)
            if head is not None and head.offered < 0:
                head.offered = self.cycle
        self.sts_valid_seen = bool(valid)
        if not valid or not read_bit(self.pins.sts_tready):
            return
        self.sts_valid_seen = False
        word, unknown = read_word(dut.sts_tdata)
        if unknown:
            self.error("sts_tdata has unknown bits in a transfer")
        status = Status.decode(word)
        if not read_bit(dut.sts_tlast):
            self.error(f"status seq {status.seq} without sts_tlast")
        if status.reserved:
            self.error(f"status seq {status.seq} has reserved bits 0x{status.reserved:x}")
        entry, problem = self.model.status(self.cycle, status.seq, status.code)
        if problem:
            self.error(problem)
        if not self.order:
            self.error(f"status seq {status.seq} code {status.code} answers no command")
            return
        record = self.order.popleft()
        if record.transfer < 0:
            self.error(f"status seq {status.seq} arrives before its command transferred")
        record.status = status
        record.status_cycle = self.cycle
        if record.expect is not None and status.code not in record.expect:
            allowed = "/".join(code_name(code) for code in record.expect)
            self.error(f"{record.command}: answered {status.name}, the test expects {allowed}")
        for _ in range(self.sts.count()):
            self.sts.recv_nowait()

    # -------------------------------------------------------------------------
    # APB monitor
    # -------------------------------------------------------------------------

    def _sample_apb(self):
        dut = self.dut
        if not (read_bit(self.pins.apb_psel) and read_bit(self.pins.apb_penable)):
            return
        if not read_bit(dut.apb_pready):
            return
        address = int(dut.apb_paddr.value) & ~3
        write = read_bit(dut.apb_pwrite)
        data = int(dut.apb_pwdata.value)
        strobe = int(dut.apb_pstrb.value)
        error = read_bit(dut.apb_pslverr)
        read_data = None if write else read_word(dut.apb_prdata)[0]
        self.apb_accesses.append((self.cycle, address, write, data, strobe, error, read_data))
        if not write or error:
            return
        value = self.registers.write(address, data, strobe)
        if address == reg.GROUP_BASE and value is not None:
            self.model.group_base.set(self.cycle, value)

    # -------------------------------------------------------------------------
    # Summaries
    # -------------------------------------------------------------------------

    def accepts_between(self, begin, end):
        return [sum(1 for accept in state.accepts if begin <= accept < end) for state in self.port]

    def max_wait(self, port, begin, end):
        state = self.port[port]
        waits = [wait for wait, accept in zip(state.waits, state.accepts) if begin <= accept < end]
        return max(waits) if waits else None


def unknown_ports(vector):
    text = str(vector.handle.value).lower()
    ports = []
    for port in range(vector.ports):
        low = len(text) - (port + 1) * vector.width
        if any(bit in "xz" for bit in text[low : low + vector.width]):
            ports.append(port)
    return ports


def format_result(result):
    resolved, group, nh = result
    return f"(resolved {resolved} group {group} nh {nh})"


def group_of(nh):
    return nh % GROUPS
