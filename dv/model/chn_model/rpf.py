# =============================================================================
# rpf.py : unicast RPF verdict and next-hop-to-port table
# =============================================================================

from .routes import FOREVER, History

NH_PORT_ENTRIES = 1 << 14


class NextHopPortTable:
    """Entries of {valid, port}, each written in a stated cycle."""

    def __init__(self):
        self.entries = {}

    def write(self, cycle, index, valid, port):
        entry = self.entries.setdefault(index, History((0, 0)))
        entry.set(cycle, (valid & 1, port & 0xFF))

    def at(self, index, cycle=FOREVER):
        entry = self.entries.get(index)
        return (0, 0) if entry is None else entry.at(cycle)


def rpf_verdict(strict, source_hit, source_len, source_nh, in_port, table, cycle):
    if not source_hit or source_len < 1:
        return False
    if not strict:
        return True
    valid, port = table.at(source_nh, cycle)
    return bool(valid) and port == in_port
