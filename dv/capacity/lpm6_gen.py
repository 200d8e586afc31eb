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
from chn_routes6 import ADDR_BITS, Churn, enterprise_mix, mask, route_addresses  # noqa: E402

SEEDS = {
    "order": 0x6EED0811,
    "lookups": 0x6EED0812,
    "burst": 0x6EED0813,
}

OPCODE_ADD = 1
OPCODE_MODIFY = 2
OPCODE_DELETE = 3

# Shares of the lookup sample
ROUTE_EDGE_SHARE = 0.5

# Burst after the churn: a long entry of VRF 0, then a short entry in every VRF
NUM_VRF = 16
BURST_LONG = (0, 3, 1 << 125)
BURST_SHORT_LENGTH = 52


def command(opcode, seq, vrf, length, prefix, nh=0, fallback=None):
    """Both beats of a command as one 256-bit word, beat 0 in the low half."""
    beat0 = opcode | (vrf << 4) | (length << 8) | (seq << 16) | (nh << 32)
    if fallback is not None:
        fallback_length, fallback_nh = fallback
        beat0 |= (fallback_length << 48) | (1 << 56) | (fallback_nh << 58)
    return (prefix << 128) | beat0


def add_command(seq, vrf, length, prefix, nh):
    return command(OPCODE_ADD, seq, vrf, length, prefix, nh)


def fallback_of(live, vrf, length, prefix):
    """The longest live route of the VRF above the deleted one, as (len, nh)."""
    for shorter in range(length - 1, -1, -1):
        nh = live.get((vrf, shorter, prefix & mask(shorter)))
        if nh is not None:
            return shorter, nh
    return None


def churn_commands(loaded, plans, count):
    """Adds, modifies and deletes over the loaded table, each delete with the fallback of its time."""
    churn = Churn("churn", plans)
    live = dict(loaded)
    words = []
    for seq in range(count):
        operation, key, nh = churn.pick(live)
        vrf, length, prefix = key
        if operation == "set":
            opcode = OPCODE_MODIFY if key in live else OPCODE_ADD
            words.append(command(opcode, seq, vrf, length, prefix, nh))
            live[key] = nh
        else:
            del live[key]
            words.append(command(OPCODE_DELETE, seq, vrf, length, prefix, fallback=fallback_of(live, *key)))
    return words


def burst_commands(live):
    """The long entry, then per VRF a /52 over the most longer routes of the table.

    The /3 spans every aggregate of VRF 0, so each of its steps rewrites covers.
    Each /52 sits above /56 buildings and /64 subnets, whose covers it rewrites.
    """
    generator = random.Random(SEEDS["burst"])
    vrf, length, prefix = BURST_LONG
    if (vrf, length, prefix) in live:
        sys.exit("lpm6_gen: the burst's long entry is already in the table")
    words = [add_command(0, vrf, length, prefix, generator.randrange(1, 1 << 14))]
    for vrf in range(NUM_VRF):
        below = Counter(
            prefix & mask(BURST_SHORT_LENGTH)
            for key_vrf, length, prefix in live
            if key_vrf == vrf and length > BURST_SHORT_LENGTH
        )
        blocks = [block for block in sorted(below) if (vrf, BURST_SHORT_LENGTH, block) not in live]
        if not blocks:
            sys.exit(f"lpm6_gen: VRF {vrf} has no route below a /{BURST_SHORT_LENGTH}")
        block = max(blocks, key=lambda key: below[key])
        nh = generator.randrange(1, 1 << 14)
        words.append(add_command(len(words), vrf, BURST_SHORT_LENGTH, block, nh))
    return words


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
    edges = route_addresses(generator, generator.sample(keys, min(count // 4, len(keys))), per_route=2)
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
    parser.add_argument("--churn", type=int, default=0, help="commands of churn after the load")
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

    with open(args.out / "churn.hex", "w") as stream:
        for word in churn_commands(loaded, plans, args.churn):
            stream.write(f"{word:064x}\n")

    # The churn leaves the table changed, so the burst is placed by the loaded routes alone
    with open(args.out / "burst.hex", "w") as stream:
        for word in burst_commands(loaded):
            stream.write(f"{word:064x}\n")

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
