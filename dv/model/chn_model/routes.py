# =============================================================================
# routes.py : per-VRF prefix table as of each cycle
# =============================================================================

from .commands import MAX_LEN, OP_DELETE

FOREVER = float("inf")


def prefix_mask(length):
    return ((1 << length) - 1) << (MAX_LEN - length) if length else 0


MASKS = tuple(prefix_mask(length) for length in range(MAX_LEN + 1))


class History:
    """A value that changes in stated cycles.

    A change made in cycle c is seen by a reader in cycle c+1 or later, which is
    both the commit rule and the rule for register writes.
    """

    def __init__(self, initial):
        self.changes = [(-1, initial)]

    def set(self, cycle, value):
        if cycle < self.changes[-1][0]:
            raise ValueError(f"change in cycle {cycle} is older than the last one")
        self.changes.append((cycle, value))

    def at(self, cycle=FOREVER):
        changed, value = self.changes[-1]
        if changed < cycle:
            return value
        for changed, value in reversed(self.changes):
            if changed < cycle:
                return value
        return self.changes[0][1]

    @property
    def current(self):
        return self.changes[-1][1]


# -----------------------------------------------------------------------------
# Route table
# -----------------------------------------------------------------------------


class RouteTable:
    def __init__(self):
        self.routes = {}
        self.lengths = {}
        self.prefixes = {}
        self.longest_first = {}
        self.commits = 0

    def _history(self, vrf, length, prefix):
        key = (vrf, length, prefix)
        history = self.routes.get(key)
        if history is None:
            history = History(None)
            self.routes[key] = history
            self._prefixes(vrf, length)[prefix] = history
        return history

    def _prefixes(self, vrf, length):
        # Lookups walk one prefix table a length, longest first
        table = self.prefixes.get((vrf, length))
        if table is None:
            table = {}
            self.prefixes[(vrf, length)] = table
            lengths = self.lengths.setdefault(vrf, set())
            lengths.add(length)
            self.longest_first[vrf] = [
                (known, MASKS[known], self.prefixes[(vrf, known)]) for known in sorted(lengths, reverse=True)
            ]
        return table

    def commit(self, cycle, command):
        history = self._history(command.vrf, command.length, command.prefix)
        history.set(cycle, None if command.opcode == OP_DELETE else command.nh)
        self.commits += 1

    def route(self, vrf, length, prefix, cycle=FOREVER):
        history = self.routes.get((vrf, length, prefix & MASKS[length]))
        return None if history is None else history.at(cycle)

    def lookup(self, vrf, address, cycle=FOREVER, below=MAX_LEN + 1):
        """Longest route containing address, shorter than below: (hit, nh, len)."""
        for length, mask, table in self.longest_first.get(vrf, ()):
            if length >= below:
                continue
            history = table.get(address & mask)
            if history is not None:
                nh = history.at(cycle)
                if nh is not None:
                    return True, nh, length
        return False, 0, 0

    def fallback(self, vrf, prefix, length, cycle=FOREVER):
        """Fallback of a delete: (valid, len, nh) of the longest shorter cover."""
        hit, nh, cover = self.lookup(vrf, prefix, cycle, below=length)
        return (1, cover, nh) if hit else (0, 0, 0)

    def active(self, vrf=None, cycle=FOREVER):
        """Routes present in a cycle as {(vrf, len, prefix): nh}."""
        present = {}
        for key, history in self.routes.items():
            if vrf is not None and key[0] != vrf:
                continue
            nh = history.at(cycle)
            if nh is not None:
                present[key] = nh
        return present
