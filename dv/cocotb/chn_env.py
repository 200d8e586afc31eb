# =============================================================================
# chn_env.py : top-level testbench, drivers, monitors and scoreboard
# =============================================================================

import logging
import os
import random
import sys
import warnings
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import _GPISetAction
from cocotb.handle import _schedule_write as schedule_write
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))

from chn_model import (  # noqa: E402
    CODE_MALFORMED,
    CODE_OK,
    CODE_QUOTA,
    OP_ADD,
    OP_DELETE,
    Command,
    NextHopPortTable,
    PoolState,
    RegisterMap,
    Registers,
    RouteTable,
    Status,
    is_malformed,
    prefix_mask,
    rpf_verdict,
)
from chn_model import registers as reg  # noqa: E402
from chn_model.registers import merge_bytes  # noqa: E402

LATENCY       = 26
CREDITS       = 32
CLOCK_NS      = 2
INIT_LIMIT    = 20000
LOOKUP_WATCH  = 4000
STATUS_WATCH  = 40000
ERROR_LIMIT   = int(os.environ.get("CHN_ERROR_LIMIT", "40"))

REDUCED_POOLS = (1024, 1024, 2048, 1024, 1024)
POOL_PARAMS   = ("LF1_WORDS", "C2_WORDS", "LF2_WORDS", "C3_WORDS", "LF3_WORDS")

warnings.filterwarnings("ignore", category=DeprecationWarning)


def build_name():
    return os.environ.get("CHN_BUILD", "lpm4")


def build_parameters():
    """NUM_VRF and pool words of the simulated build, from the parameters given to the simulator.

    Without CHN_PARAMS the reduced build is assumed.
    """
    values = {}
    for item in os.environ.get("CHN_PARAMS", "").replace(",", " ").split():
        name, _, value = item.partition("=")
        if value:
            values[name.strip()] = int(value, 0)
    num_vrf = values.get("NUM_VRF", 2)
    pools = tuple(values.get(name, words) for name, words in zip(POOL_PARAMS, REDUCED_POOLS))
    return num_vrf, pools


# -----------------------------------------------------------------------------
# Packed per-port signals
# -----------------------------------------------------------------------------

# The cycle loop queues the drivers' words with cocotb's own write scheduler,
# which lands them in the read-write phase, because the checks of its value
# setter took about as long as the rest of the drive. The scheduler and its
# action are private names of cocotb 2.1, the version that .ci/run installs.
DEPOSIT = _GPISetAction.DEPOSIT


class PackedPorts:
    """A packed [ports][width] array, read and written as one vector."""

    def __init__(self, handle, ports, width):
        self.handle = handle
        self.ports = ports
        self.width = width
        self.mask = (1 << width) - 1
        self.shifts = [width * port for port in range(ports)]
        self.shadow = [0] * ports
        self.written = None
        self.unknown = False
        self.bits = ports * width
        self.put_int = handle._handle.set_signal_val_int
        self.put_bits = handle._handle.set_signal_val_binstr

    def read(self):
        value, unknown = read_word(self.handle)
        self.unknown = unknown
        mask = self.mask
        return [(value >> shift) & mask for shift in self.shifts]

    def drive(self):
        value = 0
        mask = self.mask
        for shift, item in zip(self.shifts, self.shadow):
            value |= (item & mask) << shift
        if value != self.written:
            if self.bits <= 32:
                schedule_write(self.handle, self.put_int, DEPOSIT, value)
            else:
                schedule_write(self.handle, self.put_bits, DEPOSIT, f"{value:0{self.bits}b}")
            self.written = value


# The monitors read the simulator's bit string directly, because building
# cocotb's logic value took two to four times as long for each read.
UNKNOWN_AS_ZERO = str.maketrans("xXzZ", "0000")


def read_bit(handle):
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return None


def read_word(handle):
    """Unknown bits read as 0 and are reported by the caller."""
    bits = handle._handle.get_signal_val_binstr()
    try:
        return int(bits, 2), False
    except ValueError:
        return int(bits.translate(UNKNOWN_AS_ZERO), 2), True


class Pins:
    """Single-bit ports that the monitors read every cycle."""

    NAMES = ("rst_n", "cmd_tready", "cmd_tvalid", "sts_tvalid", "sts_tready", "apb_psel", "apb_penable")

    def __init__(self, dut):
        for name in self.NAMES:
            setattr(self, name, getattr(dut, name))


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------


@dataclass
class Lookup:
    port: int
    vrf: int
    addr: int
    tag: int = 0
    src: int = 0
    in_port: int = 0
    transfer: int = -1


@dataclass
class CommandRecord:
    command: Command
    beats: int = 1
    expect: tuple = None
    queued: int = -1
    transfer: int = -1
    malformed: bool = False
    status: Status = None
    status_cycle: int = -1


@dataclass
class PortState:
    source: object = None
    valid_rate: float = 1.0
    credit_rate: float = 1.0
    offer: Lookup = None
    pending: deque = field(default_factory=deque)
    owed: int = 0
    tag: int = 0
    results: int = 0
    hits: int = 0
    rpf_fails: int = 0
    returns: list = field(default_factory=list)
    return_index: int = 0
    last_accept: int = -(10**9)
    latencies: list = field(default_factory=list)
    waits: list = field(default_factory=list)
    accepts: list = field(default_factory=list)
    transfer_at_ready: bool = False


class TestFailure(AssertionError):
    pass


async def start_clock(clk):
    # The simulator toggles the clock itself, which saves two Python wakeups a
    # cycle. It starts once the writes of time 0 have landed, so that its
    # first edge sees them, as the Python clock's first edge did.
    await ReadWrite()
    Clock(clk, CLOCK_NS, unit="ns", impl="gpi").start()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = build_name()
        self.rpf = self.build == "rpf2"
        self.ports = 2 if self.rpf else 4
        self.num_vrf, pool_words = build_parameters()
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.chn")
        self.map = RegisterMap(self.ports, self.rpf, self.num_vrf, pool_words)
        self.full_retries = 0

        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.ready_cycle = None
        self.reset_release = None
        self.check_init_time = False
        self.next_seq = 1
        self._reset_model()

        self.pins = Pins(dut)
        self.edge = RisingEdge(dut.clk)
        self.req_valid = PackedPorts(dut.lookup_req_valid, self.ports, 1)
        self.req_vrf = PackedPorts(dut.lookup_req_vrf, self.ports, 4)
        self.req_addr = PackedPorts(dut.lookup_req_addr, self.ports, 32)
        self.req_tag = PackedPorts(dut.lookup_req_tag, self.ports, 8)
        self.credit = PackedPorts(dut.lookup_credit_return, self.ports, 1)
        self.rsp_valid = PackedPorts(dut.lookup_rsp_valid, self.ports, 1)
        self.rsp_hit = PackedPorts(dut.lookup_rsp_hit, self.ports, 1)
        self.rsp_nh = PackedPorts(dut.lookup_rsp_nh, self.ports, 14)
        self.rsp_len = PackedPorts(dut.lookup_rsp_len, self.ports, 6)
        self.rsp_tag = PackedPorts(dut.lookup_rsp_tag, self.ports, 8)
        self.req_ready = PackedPorts(dut.lookup_req_ready, self.ports, 1)
        self.drive_groups = [self.req_valid, self.req_vrf, self.req_addr, self.req_tag, self.credit]
        if self.rpf:
            self.req_src = PackedPorts(dut.lookup_req_src, self.ports, 32)
            self.req_in_port = PackedPorts(dut.lookup_req_in_port, self.ports, 8)
            self.rsp_rpf = PackedPorts(dut.lookup_rsp_rpf_pass, self.ports, 1)
            self.drive_groups += [self.req_src, self.req_in_port]
        self.port = [PortState() for _ in range(self.ports)]

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, reset_cycles=8, wait_ready=True):
        dut = self.dut
        dut.rst_n.value = 0
        for group in self.drive_groups:
            group.drive()
        dut.cmd_tvalid.value = 0
        dut.sts_tready.value = 0
        cocotb.start_soon(start_clock(dut.clk))

        self.cmd = AxiStreamSource(AxiStreamBus.from_prefix(dut, "cmd"), dut.clk, dut.rst_n, reset_active_level=False)
        self.sts = AxiStreamSink(AxiStreamBus.from_prefix(dut, "sts"), dut.clk, dut.rst_n, reset_active_level=False)
        logging.disable(logging.INFO)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=self.rng.randrange(1 << 24))
        logging.disable(logging.NOTSET)
        self.apb.return_int = True
        # Check pslverr here, because the library fails while it formats its own pslverr message
        self.apb.pslverr_present = False
        self.apb.pprot_present = False
        self.apb.log.setLevel(logging.WARNING)
        self.cmd.log.setLevel(logging.WARNING)
        self.sts.log.setLevel(logging.WARNING)

        cocotb.start_soon(self._run())
        await self.reset(reset_cycles, wait_ready)

    async def reset(self, cycles=8, wait_ready=True):
        self.dut.rst_n.value = 0
        self.cmd.clear()
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        if wait_ready:
            await self.wait_ready()

    async def wait_ready(self, limit=50000):
        while self.ready_cycle is None:
            await self.edge
            if self.reset_release is None:
                continue
            if self.cycle - self.reset_release > limit:
                raise TestFailure(f"ports not ready {limit} cycles after reset")

    def _reset_model(self):
        self.table = RouteTable()
        self.regs = Registers(self.map)
        self.nh_ports = NextHopPortTable()
        self.nh_port_addr = 0
        self.records = {}
        self.outstanding = set()
        self.status_counts = [0, 0, 0, 0]
        self.decided_order = {}
        self.cmd_beats = []
        self.apb_accesses = []
        self.apb_waits = 0
        self.apb_last_waits = 0
        self.shadow = {address: register.reset or 0 for address, register in self.map.registers.items()}

    async def cycles(self, count):
        for _ in range(count):
            await self.edge

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.log.error("cycle %d: %s", self.cycle, text)
        if len(self.errors) >= ERROR_LIMIT:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check(self):
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # -------------------------------------------------------------------------
    # Lookup traffic
    # -------------------------------------------------------------------------

    def traffic(self, port, source, valid_rate=1.0, credit_rate=1.0):
        """source() gives (vrf, addr) or (vrf, addr, src, in_port), or None to pause."""
        state = self.port[port]
        state.source = source
        state.valid_rate = valid_rate
        state.credit_rate = credit_rate

    def stop_traffic(self):
        for state in self.port:
            state.source = None

    def lookups_idle(self):
        return all(state.offer is None and not state.pending for state in self.port)

    async def drain_lookups(self, limit=LOOKUP_WATCH):
        self.stop_traffic()
        start = self.cycle
        while not self.lookups_idle():
            await self.edge
            if self.cycle - start > limit:
                raise TestFailure("lookups did not drain")
        await self.cycles(2)

    def _next_offer(self, port, state):
        if state.source is None or self.rng.random() >= state.valid_rate:
            return None
        item = state.source()
        if item is None:
            return None
        lookup = Lookup(port, item[0], item[1], tag=state.tag)
        if len(item) > 2:
            lookup.src, lookup.in_port = item[2], item[3]
        state.tag = (state.tag + 1) & 0xFF
        return lookup

    def _drive(self):
        for port, state in enumerate(self.port):
            if state.offer is None:
                state.offer = self._next_offer(port, state)
            offer = state.offer
            if offer is not None:
                self.req_valid.shadow[port] = 1
                self.req_vrf.shadow[port] = offer.vrf
                self.req_addr.shadow[port] = offer.addr
                self.req_tag.shadow[port] = offer.tag
                if self.rpf:
                    self.req_src.shadow[port] = offer.src
                    self.req_in_port.shadow[port] = offer.in_port
            else:
                self.req_valid.shadow[port] = 0
                self.req_addr.shadow[port] = self.rng.getrandbits(32)
                self.req_vrf.shadow[port] = self.rng.getrandbits(4)
            give = state.owed > 0 and self.rng.random() < state.credit_rate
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

    def covered_by_outstanding(self, command):
        for seq in self.outstanding:
            other = self.records[seq].command
            if other.vrf != command.vrf or other.length > command.length:
                continue
            if (other.prefix ^ command.prefix) & prefix_mask(other.length) == 0:
                return True
        return False

    async def send(self, command, expect=None, beats=1, fallback=True, wait=True):
        """Queue one command frame; a delete gets its fallback from the model."""
        if command.seq == 0:
            command.seq = self.next_seq
            self.next_seq = (self.next_seq + 1) & 0xFFFF or 1
        if command.opcode == OP_DELETE and fallback:
            while self.covered_by_outstanding(command):
                await self.edge
            command.fb_valid, command.fb_len, command.fb_nh = self.table.fallback(
                command.vrf, command.prefix, command.length
            )
        record = CommandRecord(command, beats=beats, expect=expect, queued=self.cycle)
        self.records[command.seq] = record
        self.outstanding.add(command.seq)
        data = command.to_bytes()
        for beat in range(1, beats):
            data += (command.encode() ^ (beat << 16)).to_bytes(16, "little")
        self.cmd.send_nowait(AxiStreamFrame(data))
        if wait:
            await self.wait_status(command.seq)
        return record

    async def wait_status(self, seq, limit=STATUS_WATCH):
        record = self.records[seq]
        start = self.cycle
        while record.status is None:
            await self.edge
            if self.cycle - start > limit:
                raise TestFailure(f"no status for seq {seq} after {limit} cycles")
        return record.status

    async def drain_commands(self, limit=STATUS_WATCH):
        start = self.cycle
        while self.outstanding:
            await self.edge
            if self.cycle - start > limit:
                raise TestFailure(f"{len(self.outstanding)} commands without status")

    def set_status_backpressure(self, ready_rate):
        if ready_rate >= 1.0:
            self.sts.clear_pause_generator()
            self.sts.pause = False
        else:
            rate = ready_rate
            generator = self.rng

            def pauses():
                while True:
                    yield generator.random() >= rate

            self.sts.set_pause_generator(pauses())

    def set_command_gaps(self, valid_rate):
        if valid_rate >= 1.0:
            self.cmd.clear_pause_generator()
            self.cmd.pause = False
        else:
            generator = self.rng

            def pauses():
                while True:
                    yield generator.random() >= valid_rate

            self.cmd.set_pause_generator(pauses())

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def read(self, address, error=False):
        value = await self.apb.read(address)
        self._check_response(address, False, error)
        return value

    async def write(self, address, data, strobe=0xF, error=None):
        if error is None:
            error = self.write_refused(address, data, strobe)
        await self.apb.write(address, data, strb=strobe)
        self._check_response(address, True, error)

    def _check_response(self, address, write, error):
        access = self.apb_accesses[-1] if self.apb_accesses else None
        kind = "write" if write else "read"
        if access is None or access[1] != address & ~3 or access[2] != int(write):
            self.error(f"APB {kind} of {self.map.name(address)} not seen by the monitor")
        elif bool(access[5]) != error:
            self.error(f"APB {kind} of {self.map.name(address)}: pslverr {access[5]}, expected {int(error)}")

    async def pool_state(self):
        """Pages of every VRF and pool, with the limits this testbench wrote.

        Owned pages, held pages and free pages are read from the registers, so
        the result is exact only at a quiescent point (delta buffer empty and
        reclaim done), where the design has no other state to show.
        """
        usage = []
        for vrf in range(self.num_vrf):
            usage.append([await self.read(reg.pool_usage(vrf, pool)) for pool in range(len(POOL_PARAMS))])
        limits = [
            [self.shadow[reg.pool_limit(vrf, pool)] for pool in range(len(POOL_PARAMS))] for vrf in range(self.num_vrf)
        ]
        free = [await self.read(reg.pool_free(pool)) & 0x1FFFF for pool in range(len(POOL_PARAMS))]
        return PoolState.from_registers(usage, limits, free)

    def write_refused(self, address, data, strobe):
        if not self.map.mapped(address) or not self.map[address].writable:
            return True
        old = self.shadow.get(address & ~3, 0)
        return self.map.illegal(address, merge_bytes(old, data, strobe))

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def _run(self):
        read_only = ReadOnly()
        while True:
            await self.edge
            self.cycle += 1
            self._drive()
            await read_only
            self._sample()

    def _sample(self):
        dut = self.dut
        reset_level = read_bit(self.pins.rst_n)
        if reset_level == 0:
            if not self.in_reset:
                self._enter_reset()
            self._check_quiet("while rst_n is low")
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_release = self.cycle
            self.ready_cycle = None

        ready = self.req_ready.read()
        cmd_ready = read_bit(self.pins.cmd_tready)
        if self.req_ready.unknown or cmd_ready is None:
            self.error("lookup_req_ready or cmd_tready is unknown out of reset")
        if self.ready_cycle is None:
            if any(ready) or cmd_ready:
                self.ready_cycle = self.cycle
                if not all(ready) or not cmd_ready:
                    self.error(f"ports become ready apart (lookup {ready}, command {cmd_ready})")
                took = self.cycle - self.reset_release
                if took > INIT_LIMIT + 2:
                    if self.check_init_time:
                        self.error(f"initialization took {took} cycles")
                    else:
                        self.log.warning("initialization took %d cycles", took)
            else:
                self._check_quiet("during initialization")
                self._sample_apb()
                return

        self._sample_lookups(ready)
        self._sample_results()
        self._sample_commands(cmd_ready)
        self._sample_status()
        self._sample_apb()

    def _check_quiet(self, when):
        dut = self.dut
        for name, value in (
            ("lookup_req_ready", int(dut.lookup_req_ready.value)),
            ("lookup_rsp_valid", int(dut.lookup_rsp_valid.value)),
            ("cmd_tready", read_bit(dut.cmd_tready)),
            ("sts_tvalid", read_bit(dut.sts_tvalid)),
        ):
            if value != 0:
                self.error(f"{name} is {value} {when}")

    def _enter_reset(self):
        self.in_reset = True
        self.ready_cycle = None
        self.reset_release = None
        for state in self.port:
            state.offer = None
            state.pending.clear()
            state.owed = 0
            state.returns = []
            state.return_index = 0
            state.results = 0
            state.hits = 0
            state.rpf_fails = 0
            state.transfer_at_ready = False
            state.last_accept = -(10**9)
        for seq in list(self.outstanding):
            self.records[seq].status = Status(seq, -1)
        self._reset_model()

    # -------------------------------------------------------------------------
    # Lookup monitor and scoreboard
    # -------------------------------------------------------------------------

    def _sample_lookups(self, ready):
        for port, state in enumerate(self.port):
            offer = state.offer
            if offer is not None and ready[port]:
                offer.transfer = self.cycle
                if self.cycle == self.ready_cycle:
                    state.transfer_at_ready = True
                state.pending.append(offer)
                state.offer = None
            if state.pending and self.cycle - state.pending[0].transfer > LOOKUP_WATCH:
                raise TestFailure(f"port {port}: request from cycle {state.pending[0].transfer} has no result")

    def _sample_results(self):
        valid = self.rsp_valid.read()
        if self.rsp_valid.unknown:
            self.error("lookup_rsp_valid is unknown out of reset")
        if not any(valid):
            return
        hit = self.rsp_hit.read()
        nh = self.rsp_nh.read()
        length = self.rsp_len.read()
        tag = self.rsp_tag.read()
        rpf = self.rsp_rpf.read() if self.rpf else None
        accept = self.cycle - LATENCY
        for port, state in enumerate(self.port):
            if not valid[port]:
                continue
            if not state.pending:
                self.error(f"port {port}: result with no request outstanding")
                continue
            lookup = state.pending.popleft()
            state.results += 1
            self._check_timing(port, state, lookup, accept)
            if tag[port] != lookup.tag:
                self.error(f"port {port}: tag {tag[port]} where {lookup.tag} was next in order")
            expected = self.expect(lookup, accept)
            seen = (bool(hit[port]), nh[port], length[port])
            if seen != expected[:3]:
                self.error(
                    f"port {port}: vrf {lookup.vrf} addr {format_address(lookup.addr)} accepted {accept}: "
                    f"expected hit {int(expected[0])} nh {expected[1]} len {expected[2]}, "
                    f"seen hit {int(seen[0])} nh {seen[1]} len {seen[2]}"
                )
            if self.rpf and bool(rpf[port]) not in expected[3]:
                self.error(
                    f"port {port}: vrf {lookup.vrf} src {format_address(lookup.src)} in_port {lookup.in_port} "
                    f"accepted {accept}: expected rpf_pass {int(min(expected[3]))}, seen {rpf[port]}"
                )
            if hit[port]:
                state.hits += 1
            if self.rpf and not rpf[port]:
                state.rpf_fails += 1
            state.owed += 1

    def _check_timing(self, port, state, lookup, accept):
        if accept < lookup.transfer:
            self.error(f"port {port}: result {self.cycle - lookup.transfer} cycles after the transfer")
        if accept <= state.last_accept:
            self.error(f"port {port}: two results within one slot")
        returned = state.return_index
        while returned < len(state.returns) and state.returns[returned] <= accept:
            returned += 1
        state.return_index = returned
        if state.results > CREDITS + returned:
            self.error(f"port {port}: accepted without a credit ({state.results} taken, {returned} returned)")
        head = max(lookup.transfer + 2, state.last_accept + 1)
        state.latencies.append(self.cycle - lookup.transfer)
        state.waits.append(accept - head)
        state.accepts.append(accept)
        state.last_accept = accept

    def expect(self, lookup, accept):
        if self.rpf:
            source = self.resolve(lookup.vrf, lookup.src, accept, accept)
            destination = self.resolve(lookup.vrf, lookup.addr, accept + 1, accept)
            # A table write in the 26 cycles before its access phase may or may not be seen
            verdicts = {
                rpf_verdict(
                    self.regs.strict(lookup.vrf, accept),
                    source[0],
                    source[2],
                    source[1],
                    lookup.in_port,
                    self.nh_ports,
                    table_cycle,
                )
                for table_cycle in (accept, accept + LATENCY + 1)
            }
            return destination + (verdicts,)
        return self.resolve(lookup.vrf, lookup.addr, accept, accept) + (None,)

    def resolve(self, vrf, address, cycle, enable_cycle):
        if not self.regs.enabled(vrf, enable_cycle):
            return (False, 0, 0)
        return self.table.lookup(vrf, address, cycle)

    # -------------------------------------------------------------------------
    # Command and status monitors
    # -------------------------------------------------------------------------

    def _sample_commands(self, cmd_ready):
        if not cmd_ready or not read_bit(self.pins.cmd_tvalid):
            return
        self.cmd_beats.append(int(self.dut.cmd_tdata.value))
        if not read_bit(self.dut.cmd_tlast):
            return
        beats = self.cmd_beats
        self.cmd_beats = []
        command = Command.decode(beats[0])
        record = self.records.get(command.seq)
        if record is None or record.transfer >= 0:
            self.error(f"command frame with seq {command.seq} was not sent by the testbench")
            return
        record.transfer = self.cycle
        # A VRF_ENABLE write in the cycle of the last beat counts, because the
        # command is checked in the cycle after it
        enabled = self.regs.vrf_enable.at(self.cycle + 1)
        record.malformed = len(beats) > 1 or is_malformed(command, enabled, self.num_vrf)

    def _sample_status(self):
        dut = self.dut
        if not read_bit(self.pins.sts_tvalid) or not read_bit(self.pins.sts_tready):
            return
        word, unknown = read_word(dut.sts_tdata)
        if unknown:
            self.error("sts_tdata has unknown bits in a transfer")
        status = Status.decode(word)
        if not read_bit(dut.sts_tlast):
            self.error(f"status seq {status.seq} without sts_tlast")
        if status.reserved:
            self.error(f"status seq {status.seq} has reserved bits 0x{status.reserved:x}")
        record = self.records.get(status.seq)
        if record is None or status.seq not in self.outstanding:
            self.error(f"status seq {status.seq} code {status.code} answers no outstanding command")
            return
        if record.transfer < 0:
            self.error(f"status seq {status.seq} arrives before its command transferred")
        self.outstanding.discard(status.seq)
        record.status = status
        record.status_cycle = self.cycle
        if status.code < 4:
            self.status_counts[status.code] += 1
        command = record.command
        if record.malformed and status.code != CODE_MALFORMED:
            self.error(f"{command}: malformed command answered {status.name}")
        elif not record.malformed and status.code == CODE_MALFORMED:
            self.error(f"{command}: well-formed command answered malformed")
        elif command.is_delete and status.code == CODE_QUOTA:
            self.error(f"{command}: delete refused for quota")
        elif status.code > CODE_MALFORMED:
            self.error(f"{command}: status code {status.code}")
        elif record.expect is not None and status.code not in record.expect:
            allowed = "/".join(Status(0, code).name for code in record.expect)
            self.error(f"{command}: answered {status.name}, expected {allowed}")
        if status.code in (CODE_OK, CODE_QUOTA):
            queue = self.decided_order.setdefault(command.vrf, [])
            if queue and queue[-1] > record.queued:
                self.error(f"{command}: decided status out of command order within its VRF")
            queue.append(record.queued)
        if status.code == CODE_OK:
            self.table.commit(self.cycle, command)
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
            self.apb_waits += 1
            return
        self.apb_last_waits = self.apb_waits
        self.apb_waits = 0
        address = int(dut.apb_paddr.value) & ~3
        write = read_bit(dut.apb_pwrite)
        data = int(dut.apb_pwdata.value)
        strobe = int(dut.apb_pstrb.value)
        error = read_bit(dut.apb_pslverr)
        read_data = None if write else read_word(dut.apb_prdata)[0]
        self.apb_accesses.append((self.cycle, address, write, data, strobe, error, read_data))
        if not write or error:
            return
        self.regs.write(self.cycle, address, data, strobe)
        if self.map.mapped(address):
            self.shadow[address] = merge_bytes(self.shadow[address], data, strobe) & self.map[address].mask
        if address == reg.NH_PORT_ADDR:
            self.nh_port_addr = merge_bytes(self.nh_port_addr, data, strobe) & 0x3FFF
        elif address == reg.NH_PORT_DATA and self.rpf:
            valid, port = self.nh_ports.at(self.nh_port_addr)
            value = merge_bytes((valid << 8) | port, data, strobe)
            self.nh_ports.write(self.cycle, self.nh_port_addr, (value >> 8) & 1, value & 0xFF)

    # -------------------------------------------------------------------------
    # Summaries
    # -------------------------------------------------------------------------

    def latency_summary(self):
        values = [latency for state in self.port for latency in state.latencies]
        return (min(values), max(values)) if values else (None, None)


def format_address(address):
    return ".".join(str((address >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def make_command(opcode, vrf, length, prefix, nh=0, **fields):
    return Command(opcode=opcode, vrf=vrf, length=length, prefix=prefix & prefix_mask(length), nh=nh, **fields)


def add(vrf, length, prefix, nh):
    return make_command(OP_ADD, vrf, length, prefix, nh)


def delete(vrf, length, prefix):
    return make_command(OP_DELETE, vrf, length, prefix)
