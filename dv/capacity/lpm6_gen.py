#!/usr/bin/env python3
# =============================================================================
# lpm6_gen.py : IPv6 capacity load, lookups and expected results
# =============================================================================

import argparse
import random
import sys
from collections import Counter, defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "cases"))
from chn_routes6 import ADDR_BITS, enterprise_mix, mask, route_addresses  # noqa: E402

SEEDS = {
    "order": 0x6EED0811,
    "lookups": 0x6EED0812,
}

OPCODE_ADD = 1

# Shares of the lookup sample
ROUTE_EDGE_SHARE = 0.5


def add_command(seq, vrf, length, prefix, nh):
    """Both beats of an add as one 256-bit word, beat 0 in the low half."""
    beat0 = OPCODE_ADD | (vrf << 4) | (length << 8) | (seq << 16) | (nh << 32)
    return (prefix << 128) | beat0


class Reference:
    """Longest match over the loaded routes, one table per VRF."""

    def __init__(self, routes):
        self.routes = routes
        self.lengths = defaultdict(set)
        for vrf, length, _ in routes:
            self.lengths[vrf].add(length)
        self.lengths = {vrf: sorted(lengths, reverse=True) for vrf, lengths in self.lengths.items()}

    def lookup(self, vrf, address):
        for length in self.lengths.get(vrf, ()):
            nh = self.routes.get((vrf, length, address & mask(length)))
            if nh is not None:
                return 1, nh, length
        return 0, 0, 0


def lookup_sample(routes, plans, count):
    generator = random.Random(SEEDS["lookups"])
    keys = sorted(routes)
    edges = route_addresses(generator, generator.sample(keys, count // 4), per_route=2)
    generator.shuffle(edges)
    sample = edges[: int(count * ROUTE_EDGE_SHARE)]
    vrfs = sorted(plans)
    weights = [plans[vrf].count for vrf in vrfs]
    while len(sample) < count:
        vrf = generator.choices(vrfs, weights)[0]
        sample.append((vrf, plans[vrf].address()))
    generator.shuffle(sample)
    return sample


def main():
    parser = argparse.ArgumentParser(description="Write the IPv6 capacity run's inputs.")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--loaded", type=int, default=16384)
    parser.add_argument("--lookups", type=int, default=8192)
    args = parser.parse_args()

    routes, plans = enterprise_mix("capacity")
    keys = sorted(routes)
    if args.loaded > len(keys):
        parser.error(f"the mix has {len(keys)} prefixes, fewer than {args.loaded}")

    # Shuffled so the VRFs interleave as in a full table load
    order = random.Random(SEEDS["order"])
    order.shuffle(keys)
    keys = keys[: args.loaded]
    loaded = {key: routes[key] for key in keys}

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "routes.hex", "w") as stream:
        for seq, (vrf, length, prefix) in enumerate(keys):
            stream.write(f"{add_command(seq, vrf, length, prefix, loaded[(vrf, length, prefix)]):064x}\n")

    # Expected results come from the routes alone
    reference = Reference(loaded)
    sample = lookup_sample(loaded, plans, args.lookups)
    with open(args.out / "lookups.hex", "w") as lookups, open(args.out / "expected.txt", "w") as expected:
        for index, (vrf, address) in enumerate(sample):
            lookups.write(f"{(vrf << ADDR_BITS) | address:033x}\n")
            hit, nh, length = reference.lookup(vrf, address)
            expected.write(f"{index} {vrf} {address:032x} {hit} {nh} {length}\n")

    vrfs = Counter(vrf for vrf, _, _ in keys)
    lengths = Counter(length for _, length, _ in keys)
    with open(args.out / "mix.txt", "w") as stream:
        stream.write(f"prefixes {len(keys)}\n")
        for vrf in sorted(vrfs):
            stream.write(f"vrf {vrf} {vrfs[vrf]}\n")
        for length in sorted(lengths):
            stream.write(f"length {length} {lengths[length]}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
