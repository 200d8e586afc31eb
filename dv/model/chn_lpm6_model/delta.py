# =============================================================================
# delta.py : pending delta entries and the block's three-source result rule
# =============================================================================

from dataclasses import dataclass

from .commands import MAX_LEN, OP_DELETE
from .routes import MASKS


@dataclass
class Entry:
    vrf: int
    length: int
    prefix: int
    delete: bool
    nh: int = 0
    fb_valid: int = 0
    fb_len: int = 0
    fb_nh: int = 0

    def contains(self, vrf, address):
        return vrf == self.vrf and address & MASKS[self.length] == self.prefix


class DeltaTable:
    """A trie, default routes and pending entries, kept as the block keeps them.

    Expected results never come from here. Its checks show that the result
    rule of pending entries, with fallbacks rewritten as later commands
    commit, gives the longest match over the committed routes.
    """

    def __init__(self):
        self.trie = {}
        self.defaults = {}
        self.entries = []

    def commit(self, command):
        prefix = command.prefix & MASKS[command.length]
        delete = command.opcode == OP_DELETE
        for entry in self.entries:
            if not entry.delete or entry.vrf != command.vrf or entry.length <= command.length:
                continue
            if entry.prefix & MASKS[command.length] != prefix:
                continue
            if not delete and (not entry.fb_valid or command.length >= entry.fb_len):
                entry.fb_valid, entry.fb_len, entry.fb_nh = 1, command.length, command.nh
            elif delete and entry.fb_valid and entry.fb_len == command.length:
                entry.fb_valid, entry.fb_len, entry.fb_nh = command.fb_valid, command.fb_len, command.fb_nh
        self.entries = [entry for entry in self.entries if (entry.vrf, entry.length, entry.prefix) != command.key]
        self.entries.append(
            Entry(command.vrf, command.length, prefix, delete, command.nh, command.fb_valid, command.fb_len, command.fb_nh)
        )

    def retire(self, index):
        """Fold one entry into the trie or the default route."""
        entry = self.entries.pop(index)
        store = self.defaults if entry.length == 0 else self.trie
        key = (entry.vrf, entry.length, entry.prefix)
        if entry.delete:
            store.pop(key, None)
        else:
            store[key] = entry.nh

    def lookup(self, vrf, address):
        """(hit, nh, len) by the delta, trie and default rule."""
        delta = None
        for entry in self.entries:
            if entry.contains(vrf, address) and (delta is None or entry.length > delta.length):
                delta = entry
        trie = None
        for length in range(MAX_LEN, 0, -1):
            nh = self.trie.get((vrf, length, address & MASKS[length]))
            if nh is not None:
                trie = (length, nh)
                break
        if delta is not None and (trie is None or trie[0] <= delta.length):
            if not delta.delete:
                return True, delta.nh, delta.length
            return (True, delta.fb_nh, delta.fb_len) if delta.fb_valid else (False, 0, 0)
        if trie is not None:
            return True, trie[1], trie[0]
        if (vrf, 0, 0) in self.defaults:
            return True, self.defaults[(vrf, 0, 0)], 0
        return False, 0, 0
