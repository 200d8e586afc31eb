# =============================================================================
# commands.py : IPv6 route command frames and validation
# =============================================================================

import ipaddress
from dataclasses import dataclass

from chn_model.commands import OP_ADD, OP_DELETE, OP_MODIFY

ADDR_BITS  = 128
MAX_LEN    = 128
NH_MASK    = (1 << 14) - 1
SEQ_MASK   = (1 << 16) - 1
LEN_MASK   = 0xFF
ADDR_MASK  = (1 << ADDR_BITS) - 1
BEATS      = 2

# Reserved bits of beat 0, as (low bit, width)
RESERVED_FIELDS = ((46, 2), (57, 1), (72, 56))

OPCODE_NAMES = {OP_ADD: "add", OP_MODIFY: "modify", OP_DELETE: "delete"}


def prefix_mask(length):
    """Address bits that a prefix of this length fixes."""
    return ADDR_MASK ^ (ADDR_MASK >> length) if length < ADDR_BITS else ADDR_MASK


def reserved_mask():
    mask = 0
    for low, width in RESERVED_FIELDS:
        mask |= ((1 << width) - 1) << low
    return mask


def format_address(address):
    return str(ipaddress.IPv6Address(address & ADDR_MASK))


def format_prefix(prefix, length):
    return f"{format_address(prefix)}/{length}"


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

    def beat0(self):
        word = self.opcode & 0xF
        word |= (self.vrf & 0xF) << 4
        word |= (self.length & LEN_MASK) << 8
        word |= (self.seq & SEQ_MASK) << 16
        word |= (self.nh & NH_MASK) << 32
        word |= (self.fb_len & LEN_MASK) << 48
        word |= (self.fb_valid & 1) << 56
        word |= (self.fb_nh & NH_MASK) << 58
        return word | (self.reserved & reserved_mask())

    def beats(self):
        return [self.beat0(), self.prefix & ADDR_MASK]

    def to_bytes(self):
        return b"".join(beat.to_bytes(16, "little") for beat in self.beats())

    @classmethod
    def decode(cls, beat0, beat1=0):
        return cls(
            opcode=beat0 & 0xF,
            vrf=(beat0 >> 4) & 0xF,
            length=(beat0 >> 8) & LEN_MASK,
            seq=(beat0 >> 16) & SEQ_MASK,
            nh=(beat0 >> 32) & NH_MASK,
            fb_len=(beat0 >> 48) & LEN_MASK,
            fb_valid=(beat0 >> 56) & 1,
            fb_nh=(beat0 >> 58) & NH_MASK,
            reserved=beat0 & reserved_mask(),
            prefix=beat1 & ADDR_MASK,
        )

    def __str__(self):
        name = OPCODE_NAMES.get(self.opcode, f"op{self.opcode}")
        text = f"{name} vrf {self.vrf} {format_prefix(self.prefix, self.length)} seq {self.seq}"
        if self.is_set:
            text += f" nh {self.nh}"
        if self.is_delete:
            text += f" fallback {'/%d nh %d' % (self.fb_len, self.fb_nh) if self.fb_valid else 'none'}"
        return text


# -----------------------------------------------------------------------------
# Validation
# -----------------------------------------------------------------------------


def malformed_reason(command, vrf_enabled, num_vrf, beats=BEATS):
    """Why a frame is malformed, or None when it is well formed."""
    if beats != BEATS:
        return f"frame of {beats} beats"
    if command.opcode not in OPCODE_NAMES:
        return f"opcode {command.opcode}"
    if command.length > MAX_LEN:
        return f"length {command.length}"
    if command.prefix & ~prefix_mask(command.length) & ADDR_MASK:
        return "prefix bits set below the length"
    if command.vrf >= num_vrf:
        return f"absent VRF {command.vrf}"
    if not (vrf_enabled >> command.vrf) & 1:
        return f"disabled VRF {command.vrf}"
    if command.is_delete and command.fb_valid and command.fb_len >= command.length:
        return f"fallback /{command.fb_len} does not cover /{command.length}"
    return None


def is_malformed(command, vrf_enabled, num_vrf, beats=BEATS):
    return malformed_reason(command, vrf_enabled, num_vrf, beats) is not None
