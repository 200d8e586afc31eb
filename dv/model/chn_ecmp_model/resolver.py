# =============================================================================
# resolver.py : command order, commit rule and expected lookup results
# =============================================================================

from bisect import bisect_left
from dataclasses import dataclass

from chn_model.routes import History

from .commands import CODES, DEFAULT_GROUP_BASE, GROUPS, Command, malformed_reason, names_group
from .tables import Outcome, Tables

COMMIT_DELAY = 1

PASS_THROUGH = 1
UNRESOLVED   = (0, 1, 0)


@dataclass
class Executed:
    """One command frame in arrival order, with its predicted outcome."""

    index: int
    command: Command
    beats: int
    transfer: int
    malformed: str
    outcome: Outcome
    status_cycle: int = -1

    @property
    def code(self):
        return self.outcome.code


def result_of(view, next_hop, hash_value):
    """(resolved, group, nh) of a lookup that reads the group as view."""
    if view is None:
        return UNRESOLVED
    member = view.member_at(hash_value)
    if member is None:
        return UNRESOLVED
    return (1, 1, member)


class Resolver:
    """The block as its ports show it: commands in arrival order and lookups.

    Commands are executed on the tables as they transfer, which gives every
    status in advance, because they run one at a time in arrival order. Each
    command makes a new version of its group. A lookup accepted in cycle a
    sees the version of every command whose status transferred before
    a - COMMIT_DELAY + 1, and for the command running at a, each bucket old
    or new.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.tables = Tables()
        self.group_base = History(DEFAULT_GROUP_BASE)
        self.executed = []
        self.status_cycles = []
        self.history = {}
        self.status_counts = [0] * CODES
        self.rewrites = 0

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    def transfer(self, cycle, beats):
        """A command frame that transferred in cycle; only its first tdata word and its length are read."""
        command = Command.decode(beats[0])
        reason = malformed_reason(beats[0], len(beats), self.group_base.at(cycle))
        outcome = self.tables.execute(command, malformed=reason is not None)
        entry = Executed(len(self.executed), command, len(beats), cycle, reason, outcome)
        self.executed.append(entry)
        if outcome.changed:
            self.history.setdefault(command.group, [(0, None)]).append((entry.index + 1, outcome.after))
        return entry

    def status(self, cycle, seq, code):
        """Match a status to the oldest unanswered command; returns (entry, error text)."""
        done = len(self.status_cycles)
        if done >= len(self.executed):
            return None, f"status seq {seq} code {code} answers no command"
        entry = self.executed[done]
        entry.status_cycle = cycle
        self.status_cycles.append(cycle)
        if 0 <= code < CODES:
            self.status_counts[code] += 1
        if code == entry.code:
            self.rewrites += entry.outcome.rewrites
        if seq != entry.command.seq:
            return entry, f"status seq {seq} where {entry.command} was next in order"
        if code != entry.code:
            return entry, f"{entry.command}: status {code} where the model gives {entry.code}"
        return entry, None

    @property
    def pending(self):
        return len(self.executed) - len(self.status_cycles)

    # -------------------------------------------------------------------------
    # Lookups
    # -------------------------------------------------------------------------

    def view_at(self, group, version):
        changes = self.history.get(group)
        if not changes:
            return None
        for changed, view in reversed(changes):
            if changed <= version:
                return view
        return None

    def version_at(self, accept):
        """Commands whose whole effect a lookup accepted in that cycle sees."""
        return bisect_left(self.status_cycles, accept - COMMIT_DELAY + 1)

    def results(self, next_hop, hash_value, accept):
        """Every result allowed for a lookup accepted in that cycle."""
        group_base = self.group_base.at(accept)
        if not names_group(next_hop, group_base):
            return {(PASS_THROUGH, 0, next_hop)}
        group = next_hop % GROUPS
        version = self.version_at(accept)
        allowed = {result_of(self.view_at(group, version), next_hop, hash_value)}
        if version < len(self.executed):
            running = self.executed[version]
            if running.transfer < accept and running.outcome.changed and running.command.group == group:
                allowed.add(result_of(running.outcome.after, next_hop, hash_value))
        return allowed

    def current(self, group):
        """Latest predicted view of a group, after every transferred command."""
        return self.tables.view(group)
