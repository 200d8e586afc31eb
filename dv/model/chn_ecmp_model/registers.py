# =============================================================================
# registers.py : ECMP register map, reset values and write rules
# =============================================================================

from chn_model.registers import Register as LpmRegister
from chn_model.registers import RegisterMap as LpmRegisterMap
from chn_model.registers import merge_bytes

from .commands import CODES, DEFAULT_GROUP_BASE

ID_VALUE    = 0x45434D50
BUILD_VALUE = 0x00000404
PORTS       = 4

ID           = 0x0000
BUILD        = 0x0004
STATUS       = 0x0008
GROUP_BASE   = 0x0010
MAINT_SHARE  = 0x0014
PORT_WEIGHT  = 0x0020
LOOKUPS      = 0x0040
RESOLVED     = 0x0050
UNRESOLVED   = 0x0054
STS_COUNT    = 0x0060
REWRITES     = 0x0080
FREE_BUCKETS = 0x0084
GROUPS       = 0x0088

STATUS_INIT_DONE = 0x1
STATUS_BUSY      = 0x2


def port_weight(port):
    return PORT_WEIGHT + 4 * port


def lookups(port):
    return LOOKUPS + 4 * port


def sts_count(code):
    return STS_COUNT + 4 * code


class Register(LpmRegister):
    @property
    def counter(self):
        return self.access == "counter"


class RegisterMap(LpmRegisterMap):
    """The LPM engine's map lookups, over the resolver's registers."""

    def __init__(self):
        self.registers = {}
        self._add("ID", ID, "RO", ID_VALUE, 0xFFFFFFFF)
        self._add("BUILD", BUILD, "RO", BUILD_VALUE, 0x00000F0F)
        self._add("STATUS", STATUS, "RO", 0, 0x3)
        self._add("GROUP_BASE", GROUP_BASE, "RW", DEFAULT_GROUP_BASE, 0x3FFF)
        self._add("MAINT_SHARE", MAINT_SHARE, "RW", 8, 0x1F)
        for port in range(PORTS):
            self._add(f"PORT_WEIGHT[{port}]", port_weight(port), "RW", 1, 0xFF)
            self._add(f"LOOKUPS[{port}]", lookups(port), "counter", 0, 0xFFFFFFFF)
        self._add("RESOLVED", RESOLVED, "counter", 0, 0xFFFFFFFF)
        self._add("UNRESOLVED", UNRESOLVED, "counter", 0, 0xFFFFFFFF)
        for code in range(CODES):
            self._add(f"STS_COUNT[{code}]", sts_count(code), "counter", 0, 0xFFFFFFFF)
        self._add("REWRITES", REWRITES, "counter", 0, 0xFFFFFFFF)
        self._add("FREE_BUCKETS", FREE_BUCKETS, "RO", 65536, 0x1FFFF)
        self._add("GROUPS", GROUPS, "RO", 0, 0x7FF)

    def _add(self, name, address, access, reset, mask):
        self.registers[address] = Register(name, address, access, reset, mask)

    def __iter__(self):
        return iter(sorted(self.registers.values(), key=lambda register: register.address))

    def illegal(self, address, value):
        """A write whose field value, after the byte strobes, the block refuses."""
        address &= ~3
        if address == GROUP_BASE:
            return (value & 0x3FFF) % 1024 != 0
        if address == MAINT_SHARE:
            return (value & 0x1F) < 2
        if PORT_WEIGHT <= address < PORT_WEIGHT + 4 * PORTS:
            return (value & 0xFF) == 0
        return False

    def refused(self, address, data, strobe, current):
        """pslverr of a write, given the register's current value."""
        if not self.mapped(address):
            return True
        register = self[address]
        if not register.writable:
            return True
        if register.counter:
            return False
        return self.illegal(address, merge_bytes(current, data, strobe))

    def unmapped_samples(self):
        """Offsets around and between the registers that belong to none."""
        samples = [0x000C, 0x0018, 0x001C, 0x0030, 0x003C, 0x0058, 0x005C, 0x0078, 0x007C]
        samples += [0x008C, 0x0090, 0x00FC, 0x0100, 0x1000, 0x8000, 0xFFFC]
        return [address for address in samples if not self.mapped(address)]


class Registers:
    """Configuration values in force for lookups and commands, by cycle."""

    def __init__(self, register_map):
        self.map = register_map
        self.values = {register.address: register.reset for register in register_map if register.access == "RW"}

    def write(self, address, data, strobe):
        """Apply a write that the block accepted; returns the new value of a RW register."""
        address &= ~3
        if address not in self.values:
            return None
        value = merge_bytes(self.values[address], data, strobe) & self.map[address].mask
        self.values[address] = value
        return value
