# =============================================================================
# pools.py : page holds and the memory check of an add
# =============================================================================

from dataclasses import dataclass, field

from .commands import CODE_FULL, CODE_OK, CODE_QUOTA, NUM_POOLS, PAGE_WORDS, hold_pages


def ceil_pages(words, pool):
    return -(-words // PAGE_WORDS[pool])


@dataclass
class PoolState:
    """Pages of every VRF and pool as the registers show them, in pages.

    owned and held are indexed [vrf][pool]. Minimums and maximums stay in words,
    as POOL_LIMIT holds them. free counts the pages no VRF owns, the merge
    reserve included, so it is only exact while the reserve is home.
    """

    owned: list
    held: list
    minimum: list
    maximum: list
    free: list = field(default_factory=lambda: [0] * NUM_POOLS)

    @classmethod
    def from_registers(cls, usage, limits, free_words):
        """usage[vrf][pool] and limits[vrf][pool] as register values, free_words[pool] as POOL_FREE."""
        vrfs = range(len(usage))
        owned = [[(usage[vrf][pool] & 0xFFFF) // PAGE_WORDS[pool] for pool in range(NUM_POOLS)] for vrf in vrfs]
        held = [[(usage[vrf][pool] >> 16) // PAGE_WORDS[pool] for pool in range(NUM_POOLS)] for vrf in vrfs]
        minimum = [[limits[vrf][pool] & 0xFFFF for pool in range(NUM_POOLS)] for vrf in vrfs]
        maximum = [[limits[vrf][pool] >> 16 for pool in range(NUM_POOLS)] for vrf in vrfs]
        free = [free_words[pool] // PAGE_WORDS[pool] for pool in range(NUM_POOLS)]
        return cls(owned, held, minimum, maximum, free)

    def unmet_minimum(self, vrf, pool):
        return max(0, ceil_pages(self.minimum[vrf][pool], pool) - self.owned[vrf][pool])

    def quota_pools(self, vrf, length):
        hold = hold_pages(length)
        return [
            pool
            for pool in range(NUM_POOLS)
            if hold[pool]
            and (self.owned[vrf][pool] + self.held[vrf][pool] + hold[pool]) * PAGE_WORDS[pool] > self.maximum[vrf][pool]
        ]

    def pledged(self, pool, vrf=None, extra=0):
        """Pages the full rule keeps back in a pool, with extra held pages for vrf."""
        total = 0
        for other in range(len(self.owned)):
            held = self.held[other][pool] + (extra if other == vrf else 0)
            total += max(held, self.unmet_minimum(other, pool))
        return total

    def full_pools(self, vrf, length):
        hold = hold_pages(length)
        return [
            pool
            for pool in range(NUM_POOLS)
            if hold[pool] and self.free[pool] < 1 + self.pledged(pool, vrf, hold[pool])
        ]

    def decide(self, vrf, length):
        """Status of an add that needs a new hold; deletes never come here."""
        if self.quota_pools(vrf, length):
            return CODE_QUOTA
        if self.full_pools(vrf, length):
            return CODE_FULL
        return CODE_OK

    def grant(self, vrf, length):
        hold = hold_pages(length)
        for pool in range(NUM_POOLS):
            self.held[vrf][pool] += hold[pool]

    def room(self, vrf, pool):
        """Holds of one page that the maximum of a VRF still admits."""
        return self.maximum[vrf][pool] // PAGE_WORDS[pool] - self.owned[vrf][pool] - self.held[vrf][pool]
