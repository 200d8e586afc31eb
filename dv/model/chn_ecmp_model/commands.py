# =============================================================================
# commands.py : ECMP command and status formats, malformed rules
# =============================================================================

from dataclasses import dataclass

from chn_model.commands import Status as LpmStatus

OP_CREATE  = 1
OP_DESTROY = 2
OP_ADD     = 3
OP_REMOVE  = 4
OP_REPLACE = 5

CODE_OK        = 0
CODE_MALFORMED = 1
CODE_ABSENT    = 2
CODE_EXISTS    = 3
CODE_FULL      = 4
CODE_LIMIT     = 5
CODES          = 6

CODE_NAMES = {
    CODE_OK:        "ok",
    CODE_MALFORMED: "malformed",
    CODE_ABSENT:    "absent",
    CODE_EXISTS:    "exists",
    CODE_FULL:      "full",
    CODE_LIMIT:     "limit",
}
OP_NAMES = {OP_CREATE: "create", OP_DESTROY: "destroy", OP_ADD: "add", OP_REMOVE: "remove", OP_REPLACE: "replace"}

GROUPS         = 1024
MEMBER_MASK    = (1 << 14) - 1
SEQ_MASK       = (1 << 16) - 1
MIN_BUCKETS    = 64
MAX_BUCKETS    = 4096
MAX_MEMBERS    = 64
GROUP_SELECT   = 10
DEFAULT_GROUP_BASE = 0x3C00

# Field positions as (low bit, width)
OPCODE_FIELD     = (0, 4)
SEQ_FIELD        = (16, 16)
GROUP_FIELD      = (32, 16)
BUCKETS_FIELD    = (48, 16)
MEMBER_FIELD     = (64, 14)
NEW_MEMBER_FIELD = (80, 14)
RESERVED_FIELDS  = ((4, 12), (78, 2), (94, 34))

# Fields each opcode uses beyond opcode, seq and group
USED_FIELDS = {
    OP_CREATE:  (BUCKETS_FIELD,),
    OP_DESTROY: (),
    OP_ADD:     (MEMBER_FIELD,),
    OP_REMOVE:  (MEMBER_FIELD,),
    OP_REPLACE: (MEMBER_FIELD, NEW_MEMBER_FIELD),
}
OPTIONAL_FIELDS = (BUCKETS_FIELD, MEMBER_FIELD, NEW_MEMBER_FIELD)


def field_mask(field):
    low, width = field
    return ((1 << width) - 1) << low


def get_field(word, field):
    low, width = field
    return (word >> low) & ((1 << width) - 1)


def names_group(next_hop, group_base):
    return (next_hop >> GROUP_SELECT) == (group_base >> GROUP_SELECT)


# -----------------------------------------------------------------------------
# Command
# -----------------------------------------------------------------------------


@dataclass
class Command:
    opcode: int
    group: int = 0
    buckets: int = 0
    member: int = 0
    new_member: int = 0
    seq: int = 0
    reserved: int = 0

    def encode(self):
        word = self.opcode & 0xF
        word |= (self.seq & SEQ_MASK) << SEQ_FIELD[0]
        word |= (self.group & 0xFFFF) << GROUP_FIELD[0]
        word |= (self.buckets & 0xFFFF) << BUCKETS_FIELD[0]
        word |= (self.member & MEMBER_MASK) << MEMBER_FIELD[0]
        word |= (self.new_member & MEMBER_MASK) << NEW_MEMBER_FIELD[0]
        return word | (self.reserved & reserved_mask())

    def to_bytes(self):
        return self.encode().to_bytes(16, "little")

    @classmethod
    def decode(cls, word):
        return cls(
            opcode=get_field(word, OPCODE_FIELD),
            seq=get_field(word, SEQ_FIELD),
            group=get_field(word, GROUP_FIELD),
            buckets=get_field(word, BUCKETS_FIELD),
            member=get_field(word, MEMBER_FIELD),
            new_member=get_field(word, NEW_MEMBER_FIELD),
            reserved=word & reserved_mask(),
        )

    def __str__(self):
        text = f"{OP_NAMES.get(self.opcode, f'op{self.opcode}')} group {self.group} seq {self.seq}"
        if self.opcode == OP_CREATE:
            text += f" buckets {self.buckets}"
        if self.opcode in (OP_ADD, OP_REMOVE, OP_REPLACE):
            text += f" member {self.member}"
        if self.opcode == OP_REPLACE:
            text += f" new {self.new_member}"
        return text


def create(group, buckets):
    return Command(OP_CREATE, group=group, buckets=buckets)


def destroy(group):
    return Command(OP_DESTROY, group=group)


def add(group, member):
    return Command(OP_ADD, group=group, member=member)


def remove(group, member):
    return Command(OP_REMOVE, group=group, member=member)


def replace(group, member, new_member):
    return Command(OP_REPLACE, group=group, member=member, new_member=new_member)


def reserved_mask():
    mask = 0
    for field in RESERVED_FIELDS:
        mask |= field_mask(field)
    return mask


def valid_buckets(buckets):
    return MIN_BUCKETS <= buckets <= MAX_BUCKETS and buckets & (buckets - 1) == 0


# -----------------------------------------------------------------------------
# Malformed rules
# -----------------------------------------------------------------------------


def malformed_reason(word, beats, group_base):
    """The first malformed rule that a frame meets, or None.

    word is the frame's first beat and group_base the value in force in the
    cycle of the frame's last transfer.
    """
    opcode = get_field(word, OPCODE_FIELD)
    if opcode not in USED_FIELDS:
        return "opcode"
    reserved = word & reserved_mask()
    for field in OPTIONAL_FIELDS:
        if field not in USED_FIELDS[opcode]:
            reserved |= word & field_mask(field)
    if reserved:
        return "reserved bit"
    if get_field(word, GROUP_FIELD) >= GROUPS:
        return "group"
    if opcode == OP_CREATE and not valid_buckets(get_field(word, BUCKETS_FIELD)):
        return "buckets"
    if opcode == OP_ADD and names_group(get_field(word, MEMBER_FIELD), group_base):
        return "member names a group"
    if opcode == OP_REPLACE and names_group(get_field(word, NEW_MEMBER_FIELD), group_base):
        return "new member names a group"
    if beats > 1:
        return "frame of several beats"
    return None


# -----------------------------------------------------------------------------
# Status
# -----------------------------------------------------------------------------


class Status(LpmStatus):
    """The LPM engine's status layout, with the resolver's codes."""

    @property
    def name(self):
        return code_name(self.code)


def code_name(code):
    return CODE_NAMES.get(code, f"code {code}")
