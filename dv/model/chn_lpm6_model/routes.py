# =============================================================================
# routes.py : per-VRF IPv6 prefix table with the commit rule
# =============================================================================

from chn_model.routes import FOREVER, History
from chn_model.routes import RouteTable as Ipv4RouteTable

from .commands import MAX_LEN, OP_DELETE, prefix_mask

MASKS = [prefix_mask(length) for length in range(MAX_LEN + 1)]


class RouteTable(Ipv4RouteTable):
    """Routes keyed (vrf, len, prefix), each a history of next hops.

    A commit in cycle c is seen by lookups accepted in cycle c+1 or later.
    Fallbacks and the routes present come from the IPv4 table, on these keys.
    """

    def commit(self, cycle, command):
        key = (command.vrf, command.length, command.prefix & MASKS[command.length])
        history = self.routes.get(key)
        if history is None:
            history = History(None)
            self.routes[key] = history
            lengths = self.lengths.setdefault(command.vrf, [])
            lengths.append(command.length)
            lengths.sort(reverse=True)
        history.set(cycle, None if command.opcode == OP_DELETE else command.nh)
        self.commits += 1

    def route(self, vrf, length, prefix, cycle=FOREVER):
        history = self.routes.get((vrf, length, prefix & MASKS[length]))
        return None if history is None else history.at(cycle)

    def lookup(self, vrf, address, cycle=FOREVER, below=MAX_LEN + 1):
        """Longest route of vrf containing address and shorter than below: (hit, nh, len)."""
        routes = self.routes
        for length in self.lengths.get(vrf, ()):
            if length >= below:
                continue
            history = routes.get((vrf, length, address & MASKS[length]))
            if history is None:
                continue
            nh = history.at(cycle)
            if nh is not None:
                return True, nh, length
        return False, 0, 0

    def count(self, vrf, cycle=FOREVER):
        """VRF_ROUTES once every entry has retired: the routes present, the default route included."""
        return sum(1 for key, history in self.routes.items() if key[0] == vrf and history.at(cycle) is not None)

    def changed_since(self, vrf, cycle):
        """Routes of vrf whose next hop changed after cycle."""
        return [key for key, history in self.routes.items() if key[0] == vrf and history.changes[-1][0] > cycle]
