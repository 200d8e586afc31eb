# =============================================================================
# registers.py : IPv6 engine register map and write rules
# =============================================================================

from chn_model.registers import Register, hits, lookups, merge_bytes, port_weight
from chn_model.routes import History

from .pools import FRACTION, NUM_POOLS, pool_pages, root_pages

ID_VALUE = 0x43484E36
PORTS    = 4

ID            = 0x0000
BUILD         = 0x0004
STATUS        = 0x0008
VRF_ENABLE    = 0x0010
MERGE_SHARE   = 0x0018
PORT_WEIGHT   = 0x0020
POOL_SELECT   = 0x0040
POOL_PAGES    = 0x0044
POOL_FREE     = 0x0048
POOL_OWNED    = 0x004C
POOL_HELD     = 0x0050
VRF_MIN       = 0x0100
VRF_MAX       = 0x0104
VRF_ROUTES    = 0x0200
LOOKUPS       = 0x0500
HITS          = 0x0504
STS_OK        = 0x0540
STS_QUOTA     = 0x0544
STS_FULL      = 0x0548
STS_MALFORMED = 0x054C
MERGES        = 0x0550
DELTA_OCC     = 0x0554
DELTA_PEAK    = 0x0558

STS_COUNTERS = (STS_OK, STS_QUOTA, STS_FULL, STS_MALFORMED)
POOL_QUERY   = (POOL_PAGES, POOL_FREE, POOL_OWNED, POOL_HELD)


def vrf_min(vrf):
    return VRF_MIN + 8 * vrf


def vrf_max(vrf):
    return VRF_MAX + 8 * vrf


def vrf_routes(vrf):
    return VRF_ROUTES + 4 * vrf


def pool_select(pool, vrf=0):
    return (pool & 0x1F) | (vrf & 0xF) << 8


# -----------------------------------------------------------------------------
# Register map of one build
# -----------------------------------------------------------------------------


class RegisterMap:
    def __init__(self, num_vrf, shift):
        self.ports = PORTS
        self.num_vrf = num_vrf
        self.shift = shift
        self.vrf_bits = (1 << num_vrf) - 1
        self.pages = [pool_pages(pool, shift) for pool in range(NUM_POOLS)]
        self.registers = {}

        self._add("ID", ID, "RO", ID_VALUE, 0xFFFFFFFF)
        self._add("BUILD", BUILD, "RO", PORTS | num_vrf << 16, 0x001F000F)
        self._add("STATUS", STATUS, "RO", None, 0x1)
        self._add("VRF_ENABLE", VRF_ENABLE, "RW", self.vrf_bits, self.vrf_bits)
        self._add("MERGE_SHARE", MERGE_SHARE, "RW", 8, 0x1F)
        for port in range(PORTS):
            self._add(f"PORT_WEIGHT[{port}]", port_weight(port), "RW", 1, 0xFF)
        self._add("POOL_SELECT", POOL_SELECT, "RW", 0, 0xF1F)
        self._add("POOL_PAGES", POOL_PAGES, "RO", self.pages[0], 0x1FFF)
        self._add("POOL_FREE", POOL_FREE, "RO", self.pages[0] - root_pages(0), 0x1FFF)
        self._add("POOL_OWNED", POOL_OWNED, "RO", 0, 0x1FFF)
        self._add("POOL_HELD", POOL_HELD, "RO", 0, 0x1FFF)
        for vrf in range(num_vrf):
            self._add(f"VRF_MIN[{vrf}]", vrf_min(vrf), "RW", 0, 0x1FF)
            self._add(f"VRF_MAX[{vrf}]", vrf_max(vrf), "RW", FRACTION, 0x1FF)
            self._add(f"VRF_ROUTES[{vrf}]", vrf_routes(vrf), "RO", 0, 0x3FFFF)
        for port in range(PORTS):
            self._add(f"LOOKUPS[{port}]", lookups(port), "counter", 0, 0xFFFFFFFF)
            self._add(f"HITS[{port}]", hits(port), "counter", 0, 0xFFFFFFFF)
        for name, address in zip(("STS_OK", "STS_QUOTA", "STS_FULL", "STS_MALFORMED"), STS_COUNTERS):
            self._add(name, address, "counter", 0, 0xFFFFFFFF)
        self._add("MERGES", MERGES, "counter", 0, 0xFFFFFFFF)
        self._add("DELTA_OCC", DELTA_OCC, "RO", 0, 0x1FF)
        self._add("DELTA_PEAK", DELTA_PEAK, "RW", 0, 0x1FF)

    def _add(self, name, address, access, reset, mask):
        self.registers[address] = Register(name, address, access, reset, mask)

    def __getitem__(self, address):
        return self.registers[address & ~3]

    def __iter__(self):
        return iter(self.registers.values())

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
        if PORT_WEIGHT <= address < PORT_WEIGHT + 4 * PORTS:
            return (value & 0xFF) == 0
        if address == POOL_SELECT:
            return (value & 0x1F) >= NUM_POOLS or (value >> 8 & 0xF) >= self.num_vrf
        return False

    def unmapped_samples(self):
        """Offsets near the decoded ranges that belong to no register."""
        samples = [0x000C, 0x0014, 0x001C, 0x0030, 0x0054, 0x00FC, 0x01FC, 0x0300, 0x055C, 0x0560, 0x0FFC, 0xFFFC]
        samples += [vrf_min(vrf) for vrf in (self.num_vrf, 15)] + [vrf_max(vrf) for vrf in (self.num_vrf, 15)]
        samples += [vrf_routes(vrf) for vrf in (self.num_vrf, 15)]
        samples += [lookups(PORTS), hits(PORTS)]
        return [address for address in samples if not self.mapped(address)]


# -----------------------------------------------------------------------------
# Register state seen by lookups and commands
# -----------------------------------------------------------------------------


class Registers:
    """Settings that decide results and statuses, each a history of writes."""

    def __init__(self, register_map):
        self.map = register_map
        self.vrf_enable = History(register_map.vrf_bits)
        self.vrf_min = [History(0) for _ in range(register_map.num_vrf)]
        self.vrf_max = [History(FRACTION) for _ in range(register_map.num_vrf)]

    def write(self, cycle, address, data, strobe):
        address &= ~3
        if address == VRF_ENABLE:
            value = merge_bytes(self.vrf_enable.current, data, strobe) & self.map.vrf_bits
            self.vrf_enable.set(cycle, value)
            return
        for vrf in range(self.map.num_vrf):
            if address == vrf_min(vrf):
                self.vrf_min[vrf].set(cycle, merge_bytes(self.vrf_min[vrf].current, data, strobe) & 0x1FF)
            elif address == vrf_max(vrf):
                self.vrf_max[vrf].set(cycle, merge_bytes(self.vrf_max[vrf].current, data, strobe) & 0x1FF)

    def enabled(self, vrf, cycle):
        return vrf < self.map.num_vrf and bool((self.vrf_enable.at(cycle) >> vrf) & 1)

    def fractions(self, cycle=float("inf")):
        return [history.at(cycle) for history in self.vrf_min], [history.at(cycle) for history in self.vrf_max]
