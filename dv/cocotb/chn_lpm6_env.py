# =============================================================================
# chn_lpm6_env.py : IPv6 engine testbench, monitors and scoreboard
# =============================================================================

import logging
import os
import random
from dataclasses import dataclass

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from chn_env import Env, Lookup, PackedPorts, Pins, PortState, TestFailure, read_bit, read_word
from chn_lpm6_model import (
    CODE_MALFORMED,
    CODE_NAMES,
    CODE_OK,
    NUM_POOLS,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    PoolBounds,
    PoolState,
    RegisterMap,
    Registers,
    RouteTable,
    Status,
    StatusRules,
    format_address,
    malformed_reason,
    prefix_mask,
)
from chn_lpm6_model import registers as reg
from chn_model.registers import merge_bytes

PORTS         = 4
LATENCY       = 110
LATENCY_LIMIT = 112
ISSUE_DELAY   = 2
CREDITS       = 128
READY_AFTER   = 2
RESET_DELAY   = 2
LOOKUP_WATCH  = 4000
STATUS_WATCH  = 60000
MERGE_WATCH   = 200000
ERROR_LIMIT   = int(os.environ.get("CHN_ERROR_LIMIT", "40"))

DEFAULT_PARAMS = {"NUM_VRF": 2, "POOL_SHIFT": 4}
INIT_LIMITS    = {"reduced": 20000, "full": 40000}


def build_parameters():
    """NUM_VRF and POOL_SHIFT of the simulated build, the reduced build unless CHN_PARAMS says otherwise."""
    values = dict(DEFAULT_PARAMS)
    for item in os.environ.get("CHN_PARAMS", "").replace(",", " ").split():
        name, _, value = item.partition("=")
        if value:
            values[name.strip()] = int(value, 0)
    return values["NUM_VRF"], values["POOL_SHIFT"]


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------


@dataclass
class CommandRecord:
    command: Command
    beats: int = 2
    expect: tuple = None
    queued: int = -1
    start: int = -1
    transfer: int = -1
    legal: set = None
    reason: str = None
    enabled: int = 0
    frame_beats: int = 0
    queued_ahead: int = 0
    status: Status = None
    status_cycle: int = -1


@dataclass
class Lpm6PortState(PortState):
    first_ready: int = None


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------


class Lpm6Env(Env):
    """The LPM testbench's generic steps on the IPv6 engine's ports and model.

    One coroutine drives the lookup ports and samples every port each cycle.
    The command and status streams and APB use their libraries' drivers.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.build = "lpm6"
        self.rpf = False
        self.ports = PORTS
        self.num_vrf, self.pool_shift = build_parameters()
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.lpm6")
        self.map = RegisterMap(self.num_vrf, self.pool_shift)
        self.full_retries = 0

        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.ready_cycle = None
        self.reset_release = None
        self.check_init_time = False
        self.next_seq = 1
        self.cmd_first_ready = None
        self.init_limit = INIT_LIMITS["full" if self.pool_shift == 0 else "reduced"]
        self._reset_model()

        self.pins = Pins(dut)
        self.edge = RisingEdge(dut.clk)
        self.req_valid = PackedPorts(dut.lookup_req_valid, PORTS, 1)
        self.req_vrf = PackedPorts(dut.lookup_req_vrf, PORTS, 4)
        self.req_addr = PackedPorts(dut.lookup_req_addr, PORTS, 128)
        self.req_tag = PackedPorts(dut.lookup_req_tag, PORTS, 8)
        self.credit = PackedPorts(dut.lookup_credit_return, PORTS, 1)
        self.rsp_valid = PackedPorts(dut.lookup_rsp_valid, PORTS, 1)
        self.rsp_hit = PackedPorts(dut.lookup_rsp_hit, PORTS, 1)
        self.rsp_nh = PackedPorts(dut.lookup_rsp_nh, PORTS, 14)
        self.rsp_len = PackedPorts(dut.lookup_rsp_len, PORTS, 8)
        self.rsp_tag = PackedPorts(dut.lookup_rsp_tag, PORTS, 8)
        self.req_ready = PackedPorts(dut.lookup_req_ready, PORTS, 1)
        self.drive_groups = [self.req_valid, self.req_vrf, self.req_addr, self.req_tag, self.credit]
        self.port = [Lpm6PortState() for _ in range(PORTS)]

    def _reset_model(self):
        self.table = RouteTable()
        self.regs = Registers(self.map)
        self.rules = StatusRules(self.num_vrf, PoolBounds(PoolState.empty(self.num_vrf, self.pool_shift)))
        self.commits_since_known = 0
        self.records = {}
        self.outstanding = set()
        self.status_counts = [0, 0, 0, 0]
        self.decided_order = {}
        self.cmd_beats = []
        self.apb_accesses = []
        self.apb_waits = 0
        self.apb_last_waits = 0
        self.result_cycles = set()
        self.retired_seen = 0
        self.shadow = {address: register.reset or 0 for address, register in self.map.registers.items()}

    def figure(self, text, *arguments):
        """A measured figure, on a line of its own that starts with 'figure:'."""
        self.log.info("figure: " + text, *arguments)

    async def until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise TestFailure(f"{what} not seen within {limit} cycles")

    # -------------------------------------------------------------------------
    # Cycle monitor
    # -------------------------------------------------------------------------

    def _sample(self):
        dut = self.dut
        if read_bit(dut.rst_n) == 0:
            if not self.in_reset:
                self._enter_reset()
            self._check_quiet("while rst_n is low")
            if read_bit(dut.apb_pready):
                self.error("apb_pready is high while rst_n is low")
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_release = self.cycle
            self.ready_cycle = None
            self.cmd_first_ready = None
            for state in self.port:
                state.first_ready = None

        ready = self.req_ready.read()
        cmd_ready = read_bit(dut.cmd_tready)
        if self.req_ready.unknown or cmd_ready is None:
            self.error("lookup_req_ready or cmd_tready is unknown out of reset")
        if self.ready_cycle is None:
            if any(ready) or cmd_ready:
                self.ready_cycle = self.cycle
                took = self.cycle - self.reset_release
                if took > self.init_limit + RESET_DELAY + READY_AFTER:
                    if self.check_init_time:
                        self.error(f"ports ready {took} cycles after reset, over {self.init_limit}")
                    else:
                        self.log.warning("ports ready %d cycles after reset", took)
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
                self.error(
                    f"ports not ready {READY_AFTER} cycles after the first (lookup ports {late} late, "
                    f"command ready in {self.cmd_first_ready})"
                )

    def _sample_lookups(self, ready):
        for port, state in enumerate(self.port):
            offer = state.offer
            if offer is not None and ready[port]:
                offer.transfer = self.cycle
                state.pending.append(offer)
                state.offer = None
            if state.pending and self.cycle - state.pending[0].transfer > LOOKUP_WATCH:
                raise TestFailure(f"port {port}: request from cycle {state.pending[0].transfer} has no result")

    # -------------------------------------------------------------------------
    # Lookup traffic
    # -------------------------------------------------------------------------

    def all_ports(self, source, valid_rate=1.0, credit_rate=1.0):
        for port in range(PORTS):
            self.traffic(port, source, valid_rate, credit_rate)

    def _drive(self):
        rng = self.rng
        for port, state in enumerate(self.port):
            if state.offer is None:
                state.offer = self._next_offer(port, state)
            offer = state.offer
            if offer is not None:
                self.req_valid.shadow[port] = 1
                self.req_vrf.shadow[port] = offer.vrf
                self.req_addr.shadow[port] = offer.addr
                self.req_tag.shadow[port] = offer.tag
            else:
                self.req_valid.shadow[port] = 0
                if self.cycle & 7 == 0:
                    self.req_addr.shadow[port] = rng.getrandbits(128)
                    self.req_vrf.shadow[port] = rng.getrandbits(4)
            give = state.owed > 0 and (state.credit_rate >= 1.0 or rng.random() < state.credit_rate)
            self.credit.shadow[port] = int(give)
            if give:
                state.owed -= 1
                state.returns.append(self.cycle)
        for group in self.drive_groups:
            group.drive()
        if self.cycle % 16 == 0:
            self.dut.apb_pprot.value = rng.randrange(8)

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

    def take_seq(self, command):
        if command.seq == 0:
            command.seq = self.next_seq
            self.next_seq = (self.next_seq + 1) & 0xFFFF or 1

    async def send(self, command, expect=None, beats=2, fallback=True, wait=True):
        """Queue one command frame; a delete gets its fallback from the model.

        A frame of other than two beats repeats beat 0 or is cut to it.
        """
        self.take_seq(command)
        if command.opcode == OP_DELETE and fallback:
            while self.covered_by_outstanding(command):
                await RisingEdge(self.dut.clk)
            command.fb_valid, command.fb_len, command.fb_nh = self.table.fallback(
                command.vrf, command.prefix, command.length
            )
        record = CommandRecord(command, beats=beats, expect=expect, queued=self.cycle)
        self.records[command.seq] = record
        self.outstanding.add(command.seq)
        words = command.beats()
        while len(words) < beats:
            words.append(words[0] ^ (len(words) << 100))
        data = b"".join(word.to_bytes(16, "little") for word in words[:beats])
        self.cmd.send_nowait(AxiStreamFrame(data))
        if wait:
            await self.wait_status(command.seq)
        return record

    def queued_ahead(self, command):
        count = 0
        for seq in self.outstanding:
            other = self.records[seq]
            if seq == command.seq or other.transfer < 0 or other.legal == {CODE_MALFORMED}:
                continue
            if other.command.vrf == command.vrf:
                count += 1
        return count

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def read_pool(self, pool, vrf=0):
        """(pages, free, owned, held) of one pool and VRF through the indirect registers."""
        await self.write(reg.POOL_SELECT, reg.pool_select(pool, vrf))
        values = []
        for address in reg.POOL_QUERY:
            values.append(await self.read(address) & 0x1FFF)
        return tuple(values)

    async def pool_state(self):
        """Pages of every VRF and pool; exact only with the delta buffer empty and reclaim done."""
        state = PoolState.empty(self.num_vrf, self.pool_shift, *self.regs.fractions())
        for pool in range(NUM_POOLS):
            for vrf in range(self.num_vrf):
                pages, free, owned, held = await self.read_pool(pool, vrf)
                if pages != state.pages[pool]:
                    self.error(f"POOL_PAGES of pool {pool} is {pages}, expected {state.pages[pool]}")
                state.free[pool] = free
                state.owned[vrf][pool] = owned
                state.held[vrf][pool] = held
        return state

    async def know_pools(self, check=True):
        """Read the pools at a quiescent point and take them as the exact memory state."""
        state = await self.pool_state()
        if check:
            for problem in state.problems():
                self.error(f"pool registers at rest: {problem}")
        self.rules = StatusRules(self.num_vrf, PoolBounds(state))
        self.commits_since_known = 0
        return state

    def write_refused(self, address, data, strobe):
        if not self.map.mapped(address) or not self.map[address].writable:
            return True
        old = self.shadow.get(address & ~3, 0)
        return self.map.illegal(address, merge_bytes(old, data, strobe))

    # -------------------------------------------------------------------------
    # Lookup monitor and scoreboard
    # -------------------------------------------------------------------------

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
        accept = self.cycle - LATENCY
        if sum(valid) > 1:
            self.error(f"results on {sum(valid)} ports in one cycle, but one lookup is accepted a cycle")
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
            if hit[port]:
                state.hits += 1
            state.owed += 1

    def _check_timing(self, port, state, lookup, accept):
        if accept < lookup.transfer + ISSUE_DELAY:
            self.error(f"port {port}: result {self.cycle - lookup.transfer} cycles after the transfer")
        if accept <= state.last_accept:
            self.error(f"port {port}: two results within one slot")
        returned = state.return_index
        while returned < len(state.returns) and state.returns[returned] <= accept:
            returned += 1
        state.return_index = returned
        if state.results > CREDITS + returned:
            self.error(f"port {port}: accepted without a credit ({state.results} taken, {returned} returned)")
        head = max(lookup.transfer + ISSUE_DELAY, state.last_accept + 1)
        state.latencies.append(self.cycle - lookup.transfer)
        state.waits.append(accept - head)
        state.accepts.append(accept)
        state.last_accept = accept

    # -------------------------------------------------------------------------
    # Command and status monitors
    # -------------------------------------------------------------------------

    def _sample_commands(self, cmd_ready):
        if not cmd_ready or not read_bit(self.dut.cmd_tvalid):
            return
        if not self.cmd_beats:
            self.frame_start = self.cycle
        self.cmd_beats.append(int(self.dut.cmd_tdata.value))
        if not read_bit(self.dut.cmd_tlast):
            return
        beats = self.cmd_beats
        self.cmd_beats = []
        command = Command.decode(beats[0], beats[1] if len(beats) > 1 else 0)
        record = self.records.get(command.seq)
        if record is None or record.transfer >= 0:
            self.error(f"command frame with seq {command.seq} was not sent by the testbench")
            return
        record.start = self.frame_start
        record.transfer = self.cycle
        record.enabled = self.regs.vrf_enable.at(self.cycle + 1)
        record.frame_beats = len(beats)
        record.reason = malformed_reason(command, record.enabled, self.num_vrf, len(beats))
        record.queued_ahead = self.queued_ahead(record.command)
        if record.reason:
            record.legal = {CODE_MALFORMED}

    def _legal(self, record):
        """Statuses the model allows, on the state in which the command was decided.

        Decisions wait for the previous decided status, so every earlier ok
        command has committed by the time this status transfers.
        """
        self.rules.pools.state.vrf_min, self.rules.pools.state.vrf_max = self.regs.fractions(self.cycle)
        return self.rules.legal(
            record.command,
            record.enabled,
            record.frame_beats,
            record.queued_ahead,
            quiet=self.commits_since_known == 0,
        )

    def _sample_status(self):
        dut = self.dut
        if not read_bit(dut.sts_tvalid) or not read_bit(dut.sts_tready):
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
            record.legal = set(CODE_NAMES)
        elif record.legal is None:
            record.legal = self._legal(record)
        self.outstanding.discard(status.seq)
        record.status = status
        record.status_cycle = self.cycle
        if status.code < 4:
            self.status_counts[status.code] += 1
        command = record.command
        if status.code not in record.legal:
            legal = "/".join(CODE_NAMES[code] for code in sorted(record.legal))
            why = f" ({record.reason})" if record.reason else ""
            self.error(f"{command}{why}: answered {status.name}, the model allows {legal}")
        elif record.expect is not None and status.code not in record.expect:
            allowed = "/".join(CODE_NAMES[code] for code in record.expect)
            self.error(f"{command}: answered {status.name}, the test expects {allowed}")
        if status.code == CODE_OK and record.reason is None:
            queue = self.decided_order.setdefault(command.vrf, [])
            if queue and queue[-1] > record.transfer:
                self.error(f"{command}: decided status out of command order within its VRF")
            queue.append(record.transfer)
            self.table.commit(self.cycle, command)
            self.rules.commit(self.cycle, command)
            self.commits_since_known += 1
        for _ in range(self.sts.count()):
            self.sts.recv_nowait()

    # -------------------------------------------------------------------------
    # APB monitor
    # -------------------------------------------------------------------------

    def _sample_apb(self):
        dut = self.dut
        if not (read_bit(dut.apb_psel) and read_bit(dut.apb_penable)):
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

    # -------------------------------------------------------------------------
    # Delta buffer
    # -------------------------------------------------------------------------

    async def occupancy(self):
        value = await self.read(reg.DELTA_OCC) & 0x1FF
        if value == 0:
            self.rules.delta.seen_empty(self.apb_accesses[-1][0])
        return value

    async def wait_merged(self, limit=MERGE_WATCH, poll=16):
        """Poll DELTA_OCC until every entry has retired; returns the cycles taken."""
        begin = self.cycle
        while await self.occupancy():
            if self.cycle - begin > limit:
                raise TestFailure(f"DELTA_OCC not 0 after {limit} cycles")
            await self.cycles(poll)
        return self.cycle - begin


def format_lookup(lookup):
    return f"port {lookup.port} vrf {lookup.vrf} {format_address(lookup.addr)}"


def make_command(opcode, vrf, length, prefix, nh=0, **fields):
    return Command(opcode=opcode, vrf=vrf, length=length, prefix=prefix & prefix_mask(length), nh=nh, **fields)


def add(vrf, length, prefix, nh):
    return make_command(OP_ADD, vrf, length, prefix, nh)


def modify(vrf, length, prefix, nh):
    return make_command(OP_MODIFY, vrf, length, prefix, nh)


def delete(vrf, length, prefix):
    return make_command(OP_DELETE, vrf, length, prefix)


__all__ = [
    "CREDITS",
    "LATENCY",
    "LATENCY_LIMIT",
    "Lookup",
    "Lpm6Env",
    "TestFailure",
    "add",
    "delete",
    "format_lookup",
    "make_command",
    "modify",
]
