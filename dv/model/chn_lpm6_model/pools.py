# =============================================================================
# pools.py : page pools, holds and memory rules
# =============================================================================

from dataclasses import dataclass, field

from chn_model.commands import CODE_FULL, CODE_OK, CODE_QUOTA

NUM_POOLS   = 29
POOL_LF1    = 0
FIRST_CHUNK = 2
STAGES      = 15
FRACTION    = 256
FLOOR_PAGES = 16
RESERVE     = 1
ROOT_PAGES  = 1

PAGE_LF1   = 16
PAGE_CHUNK = 4
PAGE_LEAF  = 64


# -----------------------------------------------------------------------------
# Pool numbering and sizes
# -----------------------------------------------------------------------------


def chunk_pool(stage):
    return 2 * stage - 3


def leaf_pool(stage):
    return 2 * stage - 2


def pool_stage(pool):
    return 1 if pool == POOL_LF1 else (pool + 3) // 2


def is_chunk_pool(pool):
    return pool % 2 == 1


def pool_name(pool):
    if pool == POOL_LF1:
        return "LF1"
    return f"{'C' if is_chunk_pool(pool) else 'LF'}{pool_stage(pool)}"


def page_words(pool):
    if pool == POOL_LF1:
        return PAGE_LF1
    return PAGE_CHUNK if is_chunk_pool(pool) else PAGE_LEAF


def full_words(pool):
    if pool == POOL_LF1:
        return 16384
    stage = pool_stage(pool)
    if is_chunk_pool(pool):
        return {5: 4096, 6: 4096, 7: 16384, 8: 2048, 15: 4096}.get(stage, 1024)
    return {5: 8192, 6: 8192, 7: 16384, 8: 4096, 15: 8192}.get(stage, 2048)


def pool_words(pool, shift):
    return max(full_words(pool) >> shift, FLOOR_PAGES * page_words(pool))


def pool_pages(pool, shift):
    return pool_words(pool, shift) // page_words(pool)


def root_pages(pool):
    """Pages that belong to no VRF: the empty segment every level-1 group shares."""
    return ROOT_PAGES if pool == POOL_LF1 else 0


def ownable_pages(pool, pages):
    """Pages that VRFs can own: all but the merge reserve and the shared empty page."""
    return pages - RESERVE - root_pages(pool)


def stage_of_len(length):
    return 1 if length <= 16 else (length - 1) >> 3


def hold_pages(length):
    """Pages an add of this length holds in each pool from commit to retirement."""
    pages = [0] * NUM_POOLS
    if 1 <= length <= 5:
        pages[POOL_LF1] = 1 << (6 - length)
    elif length >= 6:
        pages[POOL_LF1] = 1
    if length >= 17:
        for stage in range(FIRST_CHUNK, stage_of_len(length) + 1):
            pages[chunk_pool(stage)] = 1
            pages[leaf_pool(stage)] = 1
    return tuple(pages)


def max_pages(fraction, pages):
    return (min(fraction, FRACTION) * pages) >> 8


def min_pages(fraction, pages, pool=None):
    ownable = pages if pool is None else ownable_pages(pool, pages)
    return (min(fraction, FRACTION) * ownable) >> 8


# -----------------------------------------------------------------------------
# Pool state and the decision of an add
# -----------------------------------------------------------------------------


@dataclass
class PoolState:
    """Pages of every pool as the registers show them, indexed [vrf][pool]."""

    pages: list
    free: list
    owned: list
    held: list
    vrf_min: list
    vrf_max: list
    notes: list = field(default_factory=list)

    @classmethod
    def empty(cls, num_vrf, shift, vrf_min=None, vrf_max=None):
        pages = [pool_pages(pool, shift) for pool in range(NUM_POOLS)]
        return cls(
            pages=pages,
            free=[count - root_pages(pool) for pool, count in enumerate(pages)],
            owned=[[0] * NUM_POOLS for _ in range(num_vrf)],
            held=[[0] * NUM_POOLS for _ in range(num_vrf)],
            vrf_min=list(vrf_min or [0] * num_vrf),
            vrf_max=list(vrf_max or [FRACTION] * num_vrf),
        )

    def copy(self):
        return PoolState(
            list(self.pages),
            list(self.free),
            [list(row) for row in self.owned],
            [list(row) for row in self.held],
            list(self.vrf_min),
            list(self.vrf_max),
        )

    def maximum(self, vrf, pool):
        return max_pages(self.vrf_max[vrf], self.pages[pool])

    def unmet(self, vrf, pool):
        return max(0, min_pages(self.vrf_min[vrf], self.pages[pool], pool) - self.owned[vrf][pool])

    def pledged(self, pool, vrf=None, extra=0):
        """Pages the full rule keeps back, with extra held pages for vrf."""
        total = 0
        for other in range(len(self.owned)):
            held = self.held[other][pool] + (extra if other == vrf else 0)
            total += max(held, self.unmet(other, pool))
        return total

    def quota_pools(self, vrf, length):
        """Pools where the VRF's own pages leave no room."""
        hold = hold_pages(length)
        return [
            pool
            for pool in range(NUM_POOLS)
            if hold[pool] and self.owned[vrf][pool] + hold[pool] > self.maximum(vrf, pool)
        ]

    def held_over_pools(self, vrf, length):
        """Pools where the VRF's pending holds take it over its maximum, answered full."""
        hold = hold_pages(length)
        return [
            pool
            for pool in range(NUM_POOLS)
            if hold[pool] and self.owned[vrf][pool] + self.held[vrf][pool] + hold[pool] > self.maximum(vrf, pool)
        ]

    def full_pools(self, vrf, length):
        hold = hold_pages(length)
        return [
            pool
            for pool in range(NUM_POOLS)
            if hold[pool] and self.free[pool] < RESERVE + self.pledged(pool, vrf, hold[pool])
        ]

    def decide(self, vrf, length):
        """Status of an add or modify that takes a new hold, by the memory rules alone."""
        if self.quota_pools(vrf, length):
            return CODE_QUOTA
        if self.held_over_pools(vrf, length) or self.full_pools(vrf, length):
            return CODE_FULL
        return CODE_OK

    def grant(self, vrf, length):
        hold = hold_pages(length)
        for pool in range(NUM_POOLS):
            self.held[vrf][pool] += hold[pool]

    def margin(self, pool):
        """Free pages left after the reserve and every pledge."""
        return self.free[pool] - RESERVE - self.pledged(pool)

    def differences(self, other):
        """POOL_FREE, POOL_OWNED and POOL_HELD values that read otherwise than in other."""
        found = []
        for pool in range(NUM_POOLS):
            if self.free[pool] != other.free[pool]:
                found.append(f"{pool_name(pool)}: POOL_FREE {self.free[pool]}, expected {other.free[pool]}")
            for vrf in range(len(self.owned)):
                for name, seen, expected in (
                    ("POOL_OWNED", self.owned[vrf][pool], other.owned[vrf][pool]),
                    ("POOL_HELD", self.held[vrf][pool], other.held[vrf][pool]),
                ):
                    if seen != expected:
                        found.append(f"{pool_name(pool)}: {name} of VRF {vrf} {seen}, expected {expected}")
        return found

    def problems(self):
        """Broken invariants of a quiescent state (no entry pending, reclaim done)."""
        found = []
        for pool in range(NUM_POOLS):
            owned = sum(row[pool] for row in self.owned)
            if owned + self.free[pool] + root_pages(pool) != self.pages[pool]:
                found.append(f"{pool_name(pool)}: {owned} owned and {self.free[pool]} free of {self.pages[pool]} pages")
            for vrf in range(len(self.owned)):
                if self.held[vrf][pool]:
                    found.append(f"{pool_name(pool)}: VRF {vrf} holds {self.held[vrf][pool]} pages")
        return found


# -----------------------------------------------------------------------------
# Bounds while entries are pending
# -----------------------------------------------------------------------------


class PoolBounds:
    """Memory answers that stay legal after a known state while entries merge.

    A merge takes fresh pages only from its entry's hold, so owned plus held
    pages of a VRF never exceed the known state plus the holds granted since,
    and the full margin falls only by the holds granted since. A lent reserve
    page counts as free in the memory check.
    """

    def __init__(self, state):
        self.state = state
        self.granted = [[0] * NUM_POOLS for _ in range(len(state.owned))]
        self.granted_total = [0] * NUM_POOLS

    def grant(self, vrf, length):
        hold = hold_pages(length)
        for pool in range(NUM_POOLS):
            self.granted[vrf][pool] += hold[pool]
            self.granted_total[pool] += hold[pool]

    def legal(self, vrf, length, quiet=False):
        """Set of memory answers an add or modify may get.

        quiet means that nothing committed since the known state, which is then
        exact.
        """
        state = self.state
        if quiet:
            return {state.decide(vrf, length)}
        hold = hold_pages(length)
        quota_possible = False
        quota_certain = False
        full_possible = False
        for pool in range(NUM_POOLS):
            if not hold[pool]:
                continue
            maximum = state.maximum(vrf, pool)
            most = state.owned[vrf][pool] + state.held[vrf][pool] + self.granted[vrf][pool]
            if most + hold[pool] > maximum:
                quota_possible = True
                full_possible = True
            if hold[pool] > maximum:
                quota_certain = True
            if state.margin(pool) - self.granted_total[pool] < hold[pool]:
                full_possible = True
        if quota_certain:
            return {CODE_QUOTA}
        codes = {CODE_OK}
        if quota_possible:
            codes.add(CODE_QUOTA)
        if full_possible:
            codes.add(CODE_FULL)
        return codes
