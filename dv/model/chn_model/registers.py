# =============================================================================
# registers.py : register map, reset values and write rules
# =============================================================================

from dataclasses import dataclass

from .commands import NUM_POOLS
from .routes import History

ID_VALUE = 0x43484E4C

ID            = 0x0000
BUILD         = 0x0004
STATUS        = 0x0008
VRF_ENABLE    = 0x0010
RPF_STRICT    = 0x0014
MERGE_SHARE   = 0x0018
PORT_WEIGHT   = 0x0020
NH_PORT_ADDR  = 0x0040
NH_PORT_DATA  = 0x0044
POOL_LIMIT    = 0x0100
POOL_USAGE    = 0x0300
LOOKUPS       = 0x0500
HITS          = 0x0504
STS_OK        = 0x0540
STS_QUOTA     = 0x0544
STS_FULL      = 0x0548
STS_MALFORMED = 0x054C
MERGES        = 0x0550
DELTA_OCC     = 0x0554
DELTA_PEAK    = 0x0558
RPF_FAIL      = 0x055C
POOL_FREE     = 0x0560

# The shared empty segment keeps the first LF1 page out of every VRF's pages
ROOT_PAGE_WORDS = (16, 0, 0, 0, 0)
POOL_LIVE     = 0x0580
POOL_CHARGED  = 0x05A0

STS_COUNTERS = (STS_OK, STS_QUOTA, STS_FULL, STS_MALFORMED)


def port_weight(port):
    return PORT_WEIGHT + 4 * port


def pool_limit(vrf, pool):
    return POOL_LIMIT + 0x20 * vrf + 4 * pool


def pool_usage(vrf, pool):
    return POOL_USAGE + 0x20 * vrf + 4 * pool


def lookups(port):
    return LOOKUPS + 8 * port


def hits(port):
    return HITS + 8 * port


def pool_free(pool):
    return POOL_FREE + 4 * pool


def pool_live(pool):
    return POOL_LIVE + 4 * pool


def pool_charged(pool):
    return POOL_CHARGED + 4 * pool


# -----------------------------------------------------------------------------
# Register map of one build
# -----------------------------------------------------------------------------


@dataclass
class Register:
    name: str
    address: int
    access: str
    reset: int
    mask: int

    @property
    def writable(self):
        return self.access in ("RW", "counter")


class RegisterMap:
    def __init__(self, ports, rpf, num_vrf, pool_words):
        self.ports = ports
        self.rpf = rpf
        self.num_vrf = num_vrf
        self.pool_words = tuple(pool_words)
        self.vrf_bits = (1 << num_vrf) - 1
        self.registers = {}

        build_value = ports | (int(rpf) << 8) | (num_vrf << 16)
        self._add("ID", ID, "RO", ID_VALUE, 0xFFFFFFFF)
        self._add("BUILD", BUILD, "RO", build_value, 0x001F010F)
        self._add("STATUS", STATUS, "RO", None, 0x1)
        self._add("VRF_ENABLE", VRF_ENABLE, "RW", self.vrf_bits, self.vrf_bits)
        self._add("RPF_STRICT", RPF_STRICT, "RW", 0, self.vrf_bits)
        self._add("MERGE_SHARE", MERGE_SHARE, "RW", 8, 0x1F)
        for port in range(ports):
            self._add(f"PORT_WEIGHT[{port}]", port_weight(port), "RW", 1, 0xFF)
        self._add("NH_PORT_ADDR", NH_PORT_ADDR, "RW", 0, 0x3FFF)
        if rpf:
            self._add("NH_PORT_DATA", NH_PORT_DATA, "RW", None, 0x1FF)
        for vrf in range(num_vrf):
            for pool in range(NUM_POOLS):
                limit_reset = self.pool_words[pool] << 16
                self._add(f"POOL_LIMIT[{vrf}][{pool}]", pool_limit(vrf, pool), "RW", limit_reset, 0xFFFFFFFF)
                self._add(f"POOL_USAGE[{vrf}][{pool}]", pool_usage(vrf, pool), "RO", 0, 0xFFFFFFFF)
        for port in range(ports):
            self._add(f"LOOKUPS[{port}]", lookups(port), "counter", 0, 0xFFFFFFFF)
            self._add(f"HITS[{port}]", hits(port), "counter", 0, 0xFFFFFFFF)
        for name, address in zip(("STS_OK", "STS_QUOTA", "STS_FULL", "STS_MALFORMED"), STS_COUNTERS):
            self._add(name, address, "counter", 0, 0xFFFFFFFF)
        self._add("MERGES", MERGES, "counter", 0, 0xFFFFFFFF)
        self._add("DELTA_OCC", DELTA_OCC, "RO", 0, 0x1FF)
        self._add("DELTA_PEAK", DELTA_PEAK, "RW", 0, 0x1FF)
        if rpf:
            self._add("RPF_FAIL", RPF_FAIL, "counter", 0, 0xFFFFFFFF)
        for pool in range(NUM_POOLS):
            self._add(f"POOL_FREE[{pool}]", pool_free(pool), "RO", self.pool_words[pool] - ROOT_PAGE_WORDS[pool], 0x1FFFF)
            self._add(f"POOL_LIVE[{pool}]", pool_live(pool), "RO", 0, 0x1FFFF)
            self._add(f"POOL_CHARGED[{pool}]", pool_charged(pool), "RO", 0, 0x1FFFF)

    def _add(self, name, address, access, reset, mask):
        self.registers[address] = Register(name, address, access, reset, mask)

    def __getitem__(self, address):
        return self.registers[address & ~3]

    def mapped(self, address):
        return (address & ~3) in self.registers

    def name(self, address):
        register = self.registers.get(address & ~3)
        return register.name if register else f"0x{address:04x}"

    def illegal(self, address, value):
        """A write whose resulting field value the block must refuse."""
        address &= ~3
        if address == MERGE_SHARE:
            return (value & 0x1F) < 2
        if PORT_WEIGHT <= address < PORT_WEIGHT + 4 * self.ports:
            return (value & 0xFF) == 0
        return False

    def unmapped_samples(self):
        """Offsets inside the decoded ranges that belong to no register."""
        samples = [0x000C, 0x001C, 0x0048, 0x00FC, 0x05FC, 0x0FFC, 0xFFFC]
        samples += [PORT_WEIGHT + 4 * port for port in range(self.ports, 8)]
        samples += [pool_limit(vrf, pool) for vrf in range(self.num_vrf, 16) for pool in (0, 4)]
        samples += [pool_limit(0, pool) for pool in range(NUM_POOLS, 8)]
        samples += [pool_usage(self.num_vrf, 0), lookups(self.ports), hits(self.ports)]
        if not self.rpf:
            samples.append(NH_PORT_DATA)
        return [address for address in samples if not self.mapped(address)]


def merge_bytes(old, new, strobe):
    value = old
    for lane in range(4):
        if (strobe >> lane) & 1:
            value = (value & ~(0xFF << 8 * lane)) | (new & (0xFF << 8 * lane))
    return value


# -----------------------------------------------------------------------------
# Register state seen by lookups and commands
# -----------------------------------------------------------------------------


class Registers:
    def __init__(self, register_map):
        self.map = register_map
        self.vrf_enable = History(register_map.vrf_bits)
        self.rpf_strict = History(0)

    def write(self, cycle, address, data, strobe):
        address &= ~3
        if address == VRF_ENABLE:
            value = merge_bytes(self.vrf_enable.current, data, strobe) & self.map.vrf_bits
            self.vrf_enable.set(cycle, value)
        elif address == RPF_STRICT:
            value = merge_bytes(self.rpf_strict.current, data, strobe) & self.map.vrf_bits
            self.rpf_strict.set(cycle, value)

    def enabled(self, vrf, cycle):
        return vrf < self.map.num_vrf and bool((self.vrf_enable.at(cycle) >> vrf) & 1)

    def strict(self, vrf, cycle):
        return bool((self.rpf_strict.at(cycle) >> vrf) & 1)
