#!/usr/bin/env python3
# =============================================================================
# chn_routes6.py : IPv6 enterprise route mix and churn
# =============================================================================

import argparse
import random
import sys
from collections import Counter

SEEDS = {
    "small_table": 0x6EED0101,
    "lookup_mix": 0x6EED0102,
    "churn": 0x6EED0201,
    "churn_lookups": 0x6EED0202,
    "corners": 0x6EED0301,
    "review": 0x6EED0302,
    "targets": 0x6EED0401,
    "reset": 0x6EED0601,
    "registers": 0x6EED0701,
    "capacity": 0x6EED0801,
}

ADDR_BITS = 128
ADDR_MASK = (1 << ADDR_BITS) - 1
NH_LIMIT  = 1 << 14

# Prefixes of each VRF in the full mix, 16,384 in all
FULL_VRF_SIZES = (4096, 2048, 2048, 1536, 1024, 1024, 1024, 768, 768, 512, 512, 384, 256, 192, 128, 64)

# Share of a VRF's prefixes by kind, the /64 subnets taking the rest
SITE_SHARE     = 0.04
BUILDING_SHARE = 0.12
LINK_SHARE     = 0.09
LOOPBACK_SHARE = 0.09


def rng(name):
    return random.Random(SEEDS[name])


def mask(length):
    return ADDR_MASK ^ (ADDR_MASK >> length) if length < ADDR_BITS else ADDR_MASK


def next_hop(generator):
    return generator.randrange(1, NH_LIMIT)


def below(generator, prefix, length, longer):
    """A random prefix of length longer inside prefix/length."""
    return (prefix | generator.getrandbits(ADDR_BITS - length)) & mask(longer)


# -----------------------------------------------------------------------------
# One VRF of the enterprise plan
# -----------------------------------------------------------------------------


class EnterpriseVrf:
    """Address plan of one VRF: aggregates, sites, buildings, subnets, links, loopbacks.

    Sites sit inside the aggregates, buildings inside sites, subnets inside
    buildings or straight inside sites. Every link is a /127 in a /64 of its
    own from the infrastructure /56 of its site, and loopbacks share one /64
    a site.
    """

    def __init__(self, generator, vrf, count):
        self.generator = generator
        self.vrf = vrf
        self.count = count
        self.routes = {}
        self.aggregates = []
        self.sites = []
        self.buildings = []
        self.infrastructure = {}
        self.loopbacks = {}

    def _put(self, length, prefix):
        key = (self.vrf, length, prefix & mask(length))
        if key in self.routes:
            return False
        self.routes[key] = next_hop(self.generator)
        return True

    def build(self):
        generator = self.generator
        self._put(0, 0)

        # Aggregates
        global_block = (0x1 << 125) | generator.getrandbits(125)
        for _ in range(min(4, 1 + self.count // 1024)):
            length = generator.randint(32, 40)
            prefix = below(generator, global_block & mask(24), 24, length)
            if self._put(length, prefix):
                self.aggregates.append((length, prefix & mask(length)))

        # Sites and their infrastructure blocks
        sites = max(1, int(self.count * SITE_SHARE))
        while len(self.sites) < sites:
            length, prefix = generator.choice(self.aggregates)
            site = below(generator, prefix, length, 48)
            if self._put(48, site):
                self.sites.append(site)
                self.infrastructure[site] = below(generator, site, 48, 56)
                self.loopbacks[site] = below(generator, self.infrastructure[site], 56, 64)

        # Buildings
        for _ in range(max(1, int(self.count * BUILDING_SHARE))):
            site = generator.choice(self.sites)
            building = below(generator, site, 48, 56)
            if building != self.infrastructure[site] and self._put(56, building):
                self.buildings.append(building)

        # Links and loopbacks
        for _ in range(int(self.count * LINK_SHARE)):
            site = generator.choice(self.sites)
            subnet = below(generator, self.infrastructure[site], 56, 64)
            if subnet != self.loopbacks[site]:
                self._put(127, subnet)
        for _ in range(int(self.count * LOOPBACK_SHARE)):
            site = generator.choice(self.sites)
            self._put(128, below(generator, self.loopbacks[site], 64, 128))

        # Subnets to the full count
        while len(self.routes) < self.count:
            if self.buildings and generator.random() < 0.8:
                self._put(64, below(generator, generator.choice(self.buildings), 56, 64))
            else:
                site = generator.choice(self.sites)
                subnet = below(generator, site, 48, 64)
                if subnet & mask(56) != self.infrastructure[site]:
                    self._put(64, subnet)
        return self.routes

    def fresh(self, length):
        """A prefix of this length where the plan would put one."""
        generator = self.generator
        site = generator.choice(self.sites)
        if length == 0:
            return 0
        if length <= 40:
            aggregate_length, prefix = generator.choice(self.aggregates)
            return prefix & mask(length) if length <= aggregate_length else below(generator, prefix, aggregate_length, length)
        if length <= 48:
            return site & mask(length)
        if length >= 127:
            return below(generator, self.loopbacks[site], 64, length)
        if length > 64:
            return below(generator, self.infrastructure[site], 56, length)
        if self.buildings and length > 56 and generator.random() < 0.8:
            return below(generator, generator.choice(self.buildings), 56, length)
        return below(generator, site, 48, length)

    def address(self):
        """A lookup address, nearly always inside the plan."""
        generator = self.generator
        draw = generator.random()
        if draw < 0.05:
            return generator.getrandbits(ADDR_BITS)
        if draw < 0.15 and self.loopbacks:
            return below(generator, self.loopbacks[generator.choice(self.sites)], 64, 128)
        if draw < 0.25:
            return below(generator, self.infrastructure[generator.choice(self.sites)], 56, 128)
        if draw < 0.75 and self.buildings:
            return below(generator, generator.choice(self.buildings), 56, 128)
        return below(generator, generator.choice(self.sites), 48, 128)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------


def enterprise_mix(name="capacity", sizes=FULL_VRF_SIZES):
    """The enterprise mix over len(sizes) VRFs: {(vrf, len, prefix): nh} and the plans."""
    generator = rng(name)
    routes = {}
    plans = {}
    for vrf, count in enumerate(sizes):
        plan = EnterpriseVrf(generator, vrf, count)
        routes.update(plan.build())
        plans[vrf] = plan
    return routes, plans


def small_table(name="small_table", sizes=(24, 16)):
    """A small table of the same shape for the reduced build."""
    return enterprise_mix(name, sizes)


def route_addresses(generator, routes, per_route=2):
    """(vrf, address) inside, at both ends of and just past each route."""
    addresses = []
    for vrf, length, prefix in routes:
        size = 1 << (ADDR_BITS - length)
        addresses += [(vrf, prefix), (vrf, prefix + size - 1), (vrf, (prefix + size) & ADDR_MASK)]
        addresses.append((vrf, (prefix - 1) & ADDR_MASK))
        addresses += [(vrf, prefix + generator.randrange(size)) for _ in range(per_route)]
    return addresses


def near_misses(generator, vrf, prefix, length, skipped_from):
    """Addresses that agree with prefix everywhere above length but one byte.

    The byte is taken in turn from skipped_from down to the last byte above
    the route's own, so every skipped byte of a path is missed once.
    """
    addresses = []
    inside = below(generator, prefix, length, ADDR_BITS)
    last = (length - 1) // 8
    for byte in range(skipped_from, last):
        shift = ADDR_BITS - 8 * (byte + 1)
        flip = generator.randrange(1, 256)
        addresses.append((vrf, inside ^ (flip << shift)))
    return addresses


# -----------------------------------------------------------------------------
# Churn
# -----------------------------------------------------------------------------

# Churn weights by length; the short lengths cover the plan's aggregates
CHURN_LENGTHS = (
    (8, 64), (3, 56), (2, 48), (2, 127), (3, 128), (1, 36), (1, 96), (1, 0),
    (1, 12), (1, 16), (1, 24), (1, 28),
)


class Churn:
    """Random adds, modifies and deletes in the shape of the enterprise plan.

    The caller says which keys are live; the generator only picks operations.
    """

    def __init__(self, name, plans, add=0.45, modify=0.2):
        self.generator = rng(name)
        self.plans = plans
        self.vrfs = tuple(sorted(plans))
        self.add = add
        self.modify = modify
        self.weights = [weight for weight, _ in CHURN_LENGTHS]
        self.lengths = [length for _, length in CHURN_LENGTHS]

    def pick(self, live):
        """One operation: ('set', key, nh) or ('delete', key, None)."""
        generator = self.generator
        vrf = generator.choice(self.vrfs)
        keys = [key for key in live if key[0] == vrf]
        draw = generator.random()
        if not keys or draw < self.add:
            length = generator.choices(self.lengths, self.weights)[0]
            key = (vrf, length, self.plans[vrf].fresh(length) & mask(length))
            return "set", key, next_hop(generator)
        key = generator.choice(sorted(keys))
        if draw < self.add + self.modify:
            return "set", key, next_hop(generator)
        return "delete", key, None

    def address(self, vrf):
        return self.plans[vrf].address()


# -----------------------------------------------------------------------------
# Listing for the capacity run
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Write the IPv6 enterprise mix, one route a line.")
    parser.add_argument("--seed", default="capacity", choices=sorted(SEEDS))
    parser.add_argument("--summary", action="store_true", help="print prefixes by VRF and length only")
    args = parser.parse_args()
    routes, _ = enterprise_mix(args.seed)
    if args.summary:
        lengths = Counter(length for _, length, _ in routes)
        vrfs = Counter(vrf for vrf, _, _ in routes)
        print(f"{len(routes)} prefixes")
        print("by VRF    " + " ".join(f"{vrf}:{vrfs[vrf]}" for vrf in sorted(vrfs)))
        print("by length " + " ".join(f"/{length}:{lengths[length]}" for length in sorted(lengths)))
        return 0
    for (vrf, length, prefix), nh in sorted(routes.items()):
        print(f"{vrf} {length} {prefix:032x} {nh}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
