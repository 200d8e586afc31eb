# =============================================================================
# tables.py : groups, buckets and the region allocator
# =============================================================================

from dataclasses import dataclass, field

from .commands import (
    CODE_ABSENT,
    CODE_EXISTS,
    CODE_FULL,
    CODE_LIMIT,
    CODE_MALFORMED,
    CODE_OK,
    GROUPS,
    MAX_MEMBERS,
    MIN_BUCKETS,
    OP_ADD,
    OP_CREATE,
    OP_DESTROY,
    OP_REMOVE,
    OP_REPLACE,
)
from .rebalance import add_member, count_pass, remove_member, replace_member

UNITS        = 1024
UNIT_BUCKETS = MIN_BUCKETS
BUCKETS      = UNITS * UNIT_BUCKETS
MAX_BLOCK_UNITS = 4096 // UNIT_BUCKETS


# -----------------------------------------------------------------------------
# Region allocator
# -----------------------------------------------------------------------------


class Regions:
    """Units of 64 buckets; a region of n units starts at a multiple of n."""

    def __init__(self):
        self.used = [False] * UNITS
        self.free_units = UNITS

    def allocate(self, buckets):
        """Lowest part of the smallest free block that holds the region, or None."""
        units = buckets // UNIT_BUCKETS
        start = self._best_block(units)
        if start is not None:
            self.used[start : start + units] = [True] * units
            self.free_units -= units
        return start

    def _all_free(self, start, units):
        return not any(self.used[start : start + units])

    def _best_block(self, units):
        """A free block is an aligned run of free units whose buddy is not all
        free (the largest size has no buddy). The smallest that holds the
        region wins, and among blocks of one size the lowest start."""
        size = units
        while size <= MAX_BLOCK_UNITS:
            for start in range(0, UNITS, size):
                if not self._all_free(start, size):
                    continue
                if size == MAX_BLOCK_UNITS or not self._all_free(start ^ size, size):
                    return start
            size *= 2
        return None

    def release(self, start, buckets):
        units = buckets // UNIT_BUCKETS
        if not all(self.used[start : start + units]):
            raise AssertionError(f"region at unit {start} of {units} units released while free")
        self.used[start : start + units] = [False] * units
        self.free_units += units

    def fits(self, buckets):
        return self._best_block(buckets // UNIT_BUCKETS) is not None

    @property
    def free_buckets(self):
        return self.free_units * UNIT_BUCKETS


# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------


@dataclass(frozen=True)
class GroupView:
    """An active group as lookups see it."""

    base: int
    buckets: tuple

    @property
    def size(self):
        return len(self.buckets)

    def member_at(self, hash_value):
        return self.buckets[hash_value & (len(self.buckets) - 1)]

    @property
    def members(self):
        return len(count_pass(self.buckets))


@dataclass
class Outcome:
    """What one command did: its code and, when it changed a group, the views."""

    code: int
    group: int = None
    before: GroupView = None
    after: GroupView = None
    written: list = field(default_factory=list)
    minimum: int = 0
    rewrites: int = 0
    changed: bool = False


class Tables:
    def __init__(self):
        self.groups = [None] * GROUPS
        self.regions = Regions()

    @property
    def active_groups(self):
        return sum(1 for view in self.groups if view is not None)

    @property
    def free_buckets(self):
        return self.regions.free_buckets

    def view(self, group):
        return self.groups[group]

    def members(self, group):
        view = self.groups[group]
        return [] if view is None else [member for member, _ in count_pass(view.buckets)]

    def execute(self, command, malformed=False):
        """Apply one command in arrival order and return its outcome."""
        if malformed:
            return Outcome(CODE_MALFORMED)
        handler = {
            OP_CREATE: self._create,
            OP_DESTROY: self._destroy,
            OP_ADD: self._add,
            OP_REMOVE: self._remove,
            OP_REPLACE: self._replace,
        }[command.opcode]
        return handler(command, self.groups[command.group])

    def _commit(self, command, before, after, code=CODE_OK, written=(), minimum=0, rewrites=0):
        self.groups[command.group] = after
        return Outcome(code, command.group, before, after, list(written), minimum, rewrites, True)

    def _create(self, command, view):
        if view is not None:
            return Outcome(CODE_EXISTS, command.group)
        base = self.regions.allocate(command.buckets)
        if base is None:
            return Outcome(CODE_FULL, command.group)
        after = GroupView(base, (None,) * command.buckets)
        return self._commit(command, None, after, written=range(command.buckets))

    def _destroy(self, command, view):
        if view is None:
            return Outcome(CODE_ABSENT, command.group)
        self.regions.release(view.base, view.size)
        return self._commit(command, view, None)

    def _add(self, command, view):
        if view is None:
            return Outcome(CODE_ABSENT, command.group)
        working = count_pass(view.buckets)
        if any(member == command.member for member, _ in working):
            return Outcome(CODE_EXISTS, command.group)
        if len(working) >= MAX_MEMBERS:
            return Outcome(CODE_LIMIT, command.group)
        rewrite = add_member(view.buckets, command.member)
        minimum = view.size // (len(working) + 1)
        return self._rewrite(command, view, rewrite, minimum)

    def _remove(self, command, view):
        if view is None:
            return Outcome(CODE_ABSENT, command.group)
        working = count_pass(view.buckets)
        counts = dict((member, count) for member, count in working)
        if command.member not in counts:
            return Outcome(CODE_ABSENT, command.group)
        rewrite = remove_member(view.buckets, command.member)
        return self._rewrite(command, view, rewrite, counts[command.member])

    def _replace(self, command, view):
        if view is None:
            return Outcome(CODE_ABSENT, command.group)
        counts = dict((member, count) for member, count in count_pass(view.buckets))
        if command.member not in counts:
            return Outcome(CODE_ABSENT, command.group)
        if command.new_member in counts:
            return Outcome(CODE_EXISTS, command.group)
        rewrite = replace_member(view.buckets, command.member, command.new_member)
        return self._rewrite(command, view, rewrite, counts[command.member])

    def _rewrite(self, command, view, rewrite, minimum):
        if len(rewrite.written) != minimum:
            raise AssertionError(f"{command}: {len(rewrite.written)} buckets written, the minimum is {minimum}")
        after = GroupView(view.base, tuple(rewrite.buckets))
        return self._commit(command, view, after, written=rewrite.written, minimum=minimum, rewrites=minimum)
