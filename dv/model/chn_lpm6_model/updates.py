# =============================================================================
# updates.py : delta entries, command queues and the legal statuses
# =============================================================================

from chn_model.commands import CODE_FULL, CODE_MALFORMED, CODE_OK

from .commands import malformed_reason
from .pools import hold_pages

ENTRIES      = 256
RESERVED     = 8
QUEUE_DEPTH  = 4


class DeltaBounds:
    """Delta entries each VRF may have in use.

    Retirement is not seen at the ports, so every key committed since the
    buffer was last seen empty counts as pending.
    """

    def __init__(self, num_vrf):
        self.num_vrf = num_vrf
        self.shared = ENTRIES - RESERVED * num_vrf
        self.commits = []

    def commit(self, cycle, command):
        self.commits.append((cycle, command.key))

    def seen_empty(self, cycle):
        """DELTA_OCC read 0 in an access phase at cycle."""
        self.commits = [(when, key) for when, key in self.commits if when >= cycle]

    def most_used(self):
        keys = {key for _, key in self.commits}
        used = [0] * self.num_vrf
        for key in keys:
            used[key[0]] += 1
        return used, keys

    def fewest_available(self, vrf):
        used, _ = self.most_used()
        shared_taken = sum(max(0, count - RESERVED) for count in used)
        return max(0, RESERVED - used[vrf]) + max(0, self.shared - shared_taken)

    def full_possible(self, command):
        # A key with a pending entry may still need a new one, since that entry can retire first
        need = 1 if command.is_delete else 2
        return self.fewest_available(command.vrf) < need


class StatusRules:
    """Statuses that a command may get where the timing of merges is unseen."""

    def __init__(self, num_vrf, pool_bounds=None):
        self.num_vrf = num_vrf
        self.delta = DeltaBounds(num_vrf)
        self.pools = pool_bounds

    def legal(self, command, vrf_enable, beats=2, queued_ahead=0, quiet=False):
        if malformed_reason(command, vrf_enable, self.num_vrf, beats):
            return {CODE_MALFORMED}
        codes = set()
        if queued_ahead >= QUEUE_DEPTH:
            codes.add(CODE_FULL)
        if self.delta.full_possible(command):
            codes.add(CODE_FULL)
        if command.is_delete or not any(hold_pages(command.length)):
            codes.add(CODE_OK)
            return codes
        if self.pools is None:
            return codes | {CODE_OK, CODE_FULL}
        codes |= self.pools.legal(command.vrf, command.length, quiet)

        # Overwriting a pending add holds nothing new, so it passes the memory check
        if command.key in self.delta.most_used()[1]:
            codes.add(CODE_OK)
        return codes

    def commit(self, cycle, command):
        self.delta.commit(cycle, command)
        if self.pools is not None and command.is_set and any(hold_pages(command.length)):
            self.pools.grant(command.vrf, command.length)
