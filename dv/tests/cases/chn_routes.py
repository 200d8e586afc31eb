# =============================================================================
# chn_routes.py : route tables and churn on fixed named seeds
# =============================================================================

import random

SEEDS = {
    "small_table": 0x5EED0101,
    "lookup_mix": 0x5EED0102,
    "churn": 0x5EED0201,
    "churn_lookups": 0x5EED0202,
    "corners": 0x5EED0301,
    "targets": 0x5EED0401,
    "rpf": 0x5EED0501,
    "reset": 0x5EED0601,
    "registers": 0x5EED0701,
}

# Enterprise length mix as (weight, shortest, longest)
ENTERPRISE_MIX = (
    (60, 24, 24),
    (22, 16, 23),
    (12, 25, 32),
    (6, 8, 15),
)

NH_LIMIT = 1 << 14


def rng(name):
    return random.Random(SEEDS[name])


def mask(length):
    return ((1 << length) - 1) << (32 - length) if length else 0


def enterprise_length(generator):
    pick = generator.randrange(sum(weight for weight, _, _ in ENTERPRISE_MIX))
    for weight, shortest, longest in ENTERPRISE_MIX:
        if pick < weight:
            return generator.randint(shortest, longest)
        pick -= weight
    raise AssertionError("length mix")


class Sites:
    """A few address blocks that routes crowd into, so that prefixes nest."""

    def __init__(self, generator, blocks=6):
        self.generator = generator
        self.blocks = [generator.randrange(1 << 16) << 16 for _ in range(blocks)]

    def prefix(self, length):
        base = self.generator.choice(self.blocks)
        if length >= 16:
            address = base | self.generator.randrange(1 << 16)
        else:
            address = self.generator.randrange(1 << 32)
        return address & mask(length)

    def address(self):
        """A lookup address, mostly inside the blocks."""
        if self.generator.random() < 0.85:
            return self.generator.choice(self.blocks) | self.generator.randrange(1 << 16)
        return self.generator.randrange(1 << 32)


def next_hop(generator):
    return generator.randrange(1, NH_LIMIT)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------


def small_table(name="small_table", vrfs=(0, 1), per_vrf=30):
    """A few dozen routes a VRF over all three levels, with the default route."""
    generator = rng(name)
    routes = {}
    for vrf in vrfs:
        sites = Sites(generator, blocks=3)
        routes[(vrf, 0, 0)] = next_hop(generator)
        levels = [(4, 16)] * 8 + [(17, 24)] * 12 + [(25, 32)] * (per_vrf - 20)
        for shortest, longest in levels:
            length = generator.randint(shortest, longest)
            routes[(vrf, length, sites.prefix(length))] = next_hop(generator)
        for base in sites.blocks:
            routes[(vrf, 16, base)] = next_hop(generator)
            routes[(vrf, 24, base | (generator.randrange(256) << 8))] = next_hop(generator)
    return routes, generator


def enterprise_table(name, vrf, count, generator=None):
    generator = generator or rng(name)
    sites = Sites(generator)
    routes = {}
    while len(routes) < count:
        length = enterprise_length(generator)
        routes[(vrf, length, sites.prefix(length))] = next_hop(generator)
    return routes, sites


# -----------------------------------------------------------------------------
# Churn
# -----------------------------------------------------------------------------


class Churn:
    """Random adds, modifies and deletes on an enterprise mix.

    The caller says which keys are live and which may not be deleted yet. The
    generator only picks operations.
    """

    def __init__(self, name, vrfs, add=0.45, modify=0.25):
        self.generator = rng(name)
        self.vrfs = tuple(vrfs)
        self.sites = {vrf: Sites(self.generator) for vrf in self.vrfs}
        self.add = add
        self.modify = modify

    def pick(self, live):
        """One operation: ('set', key, nh) or ('delete', key, None)."""
        vrf = self.generator.choice(self.vrfs)
        keys = [key for key in live if key[0] == vrf]
        draw = self.generator.random()
        if not keys or draw < self.add:
            length = enterprise_length(self.generator)
            if self.generator.random() < 0.02:
                length = 0
            key = (vrf, length, self.sites[vrf].prefix(length))
            return "set", key, next_hop(self.generator)
        key = self.generator.choice(sorted(keys))
        if draw < self.add + self.modify:
            return "set", key, next_hop(self.generator)
        return "delete", key, None

    def address(self, vrf):
        return self.sites[vrf].address()
