# =============================================================================
# commands.py : route command and status formats, memory charges
# =============================================================================

from dataclasses import dataclass

OP_ADD    = 1
OP_MODIFY = 2
OP_DELETE = 3

CODE_OK        = 0
CODE_QUOTA     = 1
CODE_FULL      = 2
CODE_MALFORMED = 3

CODE_NAMES = {CODE_OK: "ok", CODE_QUOTA: "quota", CODE_FULL: "full", CODE_MALFORMED: "malformed"}

MAX_LEN  = 32
NH_MASK  = (1 << 14) - 1
SEQ_MASK = (1 << 16) - 1

# Reserved command bits, as (low bit, width)
RESERVED_FIELDS = ((14, 2), (78, 2), (86, 1), (102, 26))

POOLS      = ("LF1", "C2", "LF2", "C3", "LF3")
NUM_POOLS  = len(POOLS)
PAGE_WORDS = (16, 4, 64, 4, 64)


# -----------------------------------------------------------------------------
# Command
# -----------------------------------------------------------------------------


@dataclass
class Command:
    opcode: int
    vrf: int
    length: int
    prefix: int
    nh: int = 0
    seq: int = 0
    fb_valid: int = 0
    fb_len: int = 0
    fb_nh: int = 0
    reserved: int = 0

    @property
    def key(self):
        return (self.vrf, self.length, self.prefix)

    @property
    def is_delete(self):
        return self.opcode == OP_DELETE

    @property
    def is_set(self):
        return self.opcode in (OP_ADD, OP_MODIFY)

    def encode(self):
        word = self.opcode & 0xF
        word |= (self.vrf & 0xF) << 4
        word |= (self.length & 0x3F) << 8
        word |= (self.seq & SEQ_MASK) << 16
        word |= (self.prefix & 0xFFFFFFFF) << 32
        word |= (self.nh & NH_MASK) << 64
        word |= (self.fb_len & 0x3F) << 80
        word |= (self.fb_valid & 1) << 87
        word |= (self.fb_nh & NH_MASK) << 88
        return word | (self.reserved & reserved_mask())

    def to_bytes(self):
        return self.encode().to_bytes(16, "little")

    @classmethod
    def decode(cls, word):
        return cls(
            opcode=word & 0xF,
            vrf=(word >> 4) & 0xF,
            length=(word >> 8) & 0x3F,
            seq=(word >> 16) & SEQ_MASK,
            prefix=(word >> 32) & 0xFFFFFFFF,
            nh=(word >> 64) & NH_MASK,
            fb_len=(word >> 80) & 0x3F,
            fb_valid=(word >> 87) & 1,
            fb_nh=(word >> 88) & NH_MASK,
            reserved=word & reserved_mask(),
        )

    def __str__(self):
        name = {OP_ADD: "add", OP_MODIFY: "modify", OP_DELETE: "delete"}.get(self.opcode, f"op{self.opcode}")
        text = f"{name} vrf {self.vrf} {format_prefix(self.prefix, self.length)} seq {self.seq}"
        if self.is_set:
            text += f" nh {self.nh}"
        if self.is_delete:
            text += f" fallback {'/%d nh %d' % (self.fb_len, self.fb_nh) if self.fb_valid else 'none'}"
        return text


def reserved_mask():
    mask = 0
    for low, width in RESERVED_FIELDS:
        mask |= ((1 << width) - 1) << low
    return mask


def format_prefix(prefix, length):
    octets = ".".join(str((prefix >> shift) & 0xFF) for shift in (24, 16, 8, 0))
    return f"{octets}/{length}"


# -----------------------------------------------------------------------------
# Validation
# -----------------------------------------------------------------------------


def is_malformed(command, vrf_enabled, num_vrf):
    """Single-beat checks made as the command arrives."""
    if command.opcode not in (OP_ADD, OP_MODIFY, OP_DELETE):
        return True
    if command.length > MAX_LEN:
        return True
    host_bits = (1 << (MAX_LEN - command.length)) - 1
    if command.prefix & host_bits:
        return True
    if command.vrf >= num_vrf or not (vrf_enabled >> command.vrf) & 1:
        return True
    if command.is_delete and command.fb_valid and command.fb_len >= command.length:
        return True
    return False


# -----------------------------------------------------------------------------
# Status
# -----------------------------------------------------------------------------


@dataclass
class Status:
    seq: int
    code: int
    reserved: int = 0

    @classmethod
    def decode(cls, word):
        return cls(seq=word & SEQ_MASK, code=(word >> 16) & 0x7, reserved=word >> 19)

    def encode(self):
        return (self.seq & SEQ_MASK) | ((self.code & 0x7) << 16)

    @property
    def name(self):
        return CODE_NAMES.get(self.code, f"code {self.code}")


# -----------------------------------------------------------------------------
# Memory charge and hold of one add
# -----------------------------------------------------------------------------


def charge(length):
    """Words reserved in (LF1, C2, LF2, C3, LF3) by an add of this length."""
    if length == 0:
        return (0, 0, 0, 0, 0)
    if length <= 9:
        return (1 << (10 - length), 0, 0, 0, 0)
    if length <= 16:
        return (8, 0, 0, 0, 0)
    if length <= 24:
        return (8, 4, 32, 0, 0)
    return (8, 4, 32, 4, 32)


def hold_pages(length):
    """Whole pages held in (LF1, C2, LF2, C3, LF3) by an add of this length."""
    return tuple(-(-words // page) for words, page in zip(charge(length), PAGE_WORDS))
