# =============================================================================
# delta.py : delta entries counted from their decisions
# =============================================================================

from .commands import CODE_FULL, CODE_OK, hold_pages

ENTRIES  = 256
RESERVED = 8

# Reserved entries a command may bring a VRF to, and free shared entries it needs
DELETE_LIMITS = (RESERVED, 1)
SET_LIMITS    = (RESERVED - 1, 2)


class DeltaEntries:
    """Delta entries of every VRF, as reserved or shared, from decision to retirement.

    Merge take-up and retirement are not seen at the ports, so the caller says
    when an entry goes into merge or retires. A key keeps at most one pending
    entry, which a later decision on that key overwrites.
    """

    def __init__(self, num_vrf):
        self.num_vrf = num_vrf
        self.shared = ENTRIES - RESERVED * num_vrf
        self.reserved_used = [0] * num_vrf
        self.shared_used = 0
        self.pending = {}
        self.merging = []

    @property
    def occupancy(self):
        return sum(self.reserved_used) + self.shared_used

    @property
    def shared_free(self):
        return self.shared - self.shared_used

    def kind(self, command):
        """'overwrite', 'reserved', 'shared' or None (refused full) for a decided command."""
        if command.key in self.pending:
            return "overwrite"
        reserved_limit, shared_needed = DELETE_LIMITS if command.is_delete else SET_LIMITS
        if self.reserved_used[command.vrf] < reserved_limit:
            return "reserved"
        if self.shared_free >= shared_needed:
            return "shared"
        return None

    def decide(self, command):
        """Take the command's entry at its decision and give its code from the entry rule."""
        kind = self.kind(command)
        if kind is None:
            return CODE_FULL
        if kind != "overwrite":
            self._count(command.vrf, kind, 1)
            self.pending[command.key] = kind
        return CODE_OK

    def decide_with_pools(self, command, pools):
        """Code of a decided command: the entry rule, then the memory check of an add that holds pages."""
        overwrite = self.kind(command) == "overwrite"
        code = self.decide(command)
        if code != CODE_OK or overwrite or not command.is_set or not any(hold_pages(command.length)):
            return code
        code = pools.decide(command.vrf, command.length)
        if code == CODE_OK:
            pools.grant(command.vrf, command.length)
        else:
            self.refuse(command)
        return code

    def refuse(self, command):
        """The memory check refused a command that took a new entry."""
        self._release(command.key, self.pending.pop(command.key))

    def take(self, key):
        """The merge engine takes the pending entry of a key."""
        self.merging.append((key, self.pending.pop(key)))

    def retire(self, key):
        """The oldest entry of a key in merge leaves the buffer."""
        for index, (merging_key, kind) in enumerate(self.merging):
            if merging_key == key:
                del self.merging[index]
                self._release(key, kind)
                return
        raise KeyError(f"no entry of {key} in merge")

    def clear(self):
        """A reset empties the buffer."""
        self.__init__(self.num_vrf)

    def _release(self, key, kind):
        self._count(key[0], kind, -1)

    def _count(self, vrf, kind, step):
        if kind == "reserved":
            self.reserved_used[vrf] += step
        else:
            self.shared_used += step
