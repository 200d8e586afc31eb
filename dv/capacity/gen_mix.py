#!/usr/bin/env python3
# =============================================================================
# gen_mix.py : enterprise route mix for the capacity run
# =============================================================================
#
# The mix models the routing tables of an enterprise campus spread over the 16
# VRFs. Two large VRFs (corporate and services) hold more than half of the
# routes, two medium VRFs follow, and twelve small VRFs (labs, guests,
# partners, management) share the rest. Shares of the 65,536 routes by VRF:
#
#   VRF 0        34 %
#   VRF 1        22 %
#   VRF 2         8 %
#   VRF 3         6 %
#   VRF 4 to 15   2.5 % each
#
# Every VRF has a default route. The other routes of every VRF follow one
# length histogram, in percent:
#
#   /8 to /15     0.24   region and partner summaries
#   /16           2.5    site summaries and partner networks
#   /17 to /21    3.5    regional aggregates
#   /22, /23      9.0    branch subnets
#   /24          72.66   user and server subnets
#   /25 to /29    4.1    split subnets
#   /30, /31      3.5    point-to-point links
#   /32           4.5    loopbacks
#
# Routes crowd into site blocks as real address plans do. A site block is a
# /16 (from 10/8, then 172.16/12, then public space) whose /24 subnets are
# numbered from the bottom with about one in five left unused. Position 255 of
# a site holds loopback /32s, and positions 254 and 250 hold link /30s and /31s.
# Branch blocks are /16s carved into /22 and /23 branch subnets. Split subnets
# are user /24s cut by a random binary partition. The run sends the routes as
# adds in a shuffled order, so the VRFs interleave as in a full table load.
#
# The churn that follows the load draws its kinds and lengths from the
# enterprise churn mix of the reduced-size tests: a VRF at random, then an add
# of a new prefix, a modify or a delete of a loaded one, with the length taken
# from the same mix, short prefixes and the default route at its rates. Every
# delete carries the fallback that the table gives once the commands before it
# have committed, so the run counts on every earlier churn command going
# through, refused ones being sent again.
#
# A burst closes the run: a /1 of VRF 0, then while it is merged in group
# steps a /17 in the busiest site block of each of the other 15 VRFs.

import argparse
import random
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "cases"))
from chn_routes import Churn, enterprise_length  # noqa: E402

SEEDS = {
    "capacity_mix": 0x5EED0801,
    "capacity_lookups": 0x5EED0802,
    "capacity_churn": 0x5EED0803,
    "capacity_burst": 0x5EED0804,
}

ROUTES = 65536
NUM_VRF = 16
LOOKUPS = 8192
NH_LIMIT = 1 << 14

VRF_WEIGHTS = [34.0, 22.0, 8.0, 6.0] + [2.5] * 12

# Percent of the routes by prefix length
LENGTH_PERCENT = {
    8: 0.05,
    12: 0.03,
    13: 0.03,
    14: 0.05,
    15: 0.08,
    16: 2.5,
    17: 0.3,
    18: 0.4,
    19: 0.6,
    20: 1.2,
    21: 1.0,
    22: 3.5,
    23: 5.5,
    25: 1.0,
    26: 1.0,
    27: 0.8,
    28: 0.7,
    29: 0.6,
    30: 3.0,
    31: 0.5,
    32: 4.5,
}
LENGTH_PERCENT[24] = 100.0 - sum(LENGTH_PERCENT.values())

SITE_SUBNETS = (48, 190)
SITE_FILL = 0.8
SITE_USER_LIMIT = 240
LOOPBACKS_PER_BLOCK = (40, 200)
LINKS_30_PER_BLOCK = (16, 64)
LINKS_31_PER_BLOCK = (16, 128)

OP_ADD = 1
OP_MODIFY = 2
OP_DELETE = 3

# Share of the default route among churn lengths, and commands before a key is used again
CHURN_DEFAULT_SHARE = 0.02
CHURN_KEY_SPACING = 8


def mask(length):
    return ((1 << length) - 1) << (32 - length) if length else 0


def apportion(total, weights):
    """Integer shares of total in proportion to weights, largest remainder first."""
    scale = sum(weights)
    exact = [total * weight / scale for weight in weights]
    shares = [int(value) for value in exact]
    order = sorted(range(len(weights)), key=lambda index: exact[index] - shares[index], reverse=True)
    for index in order[: total - sum(shares)]:
        shares[index] += 1
    return shares


def site_space(generator):
    """Candidate /16 blocks in the order an enterprise would use them."""
    private = [(10 << 24) | (second << 16) for second in range(256)]
    generator.shuffle(private)
    private += [(172 << 24) | (second << 16) for second in range(16, 32)]
    public = []
    while len(public) < 2048:
        first = generator.randrange(1, 224)
        if first in (10, 127, 172, 192):
            continue
        public.append((first << 24) | (generator.randrange(256) << 16))
    return private + public


# -----------------------------------------------------------------------------
# One VRF
# -----------------------------------------------------------------------------


class VrfPlan:
    def __init__(self, generator, vrf, targets):
        self.generator = generator
        self.vrf = vrf
        self.left = dict(targets)
        self.routes = {}
        self.space = site_space(generator)
        self.sites = []
        self.user_subnets = []

    def take_block(self):
        return self.space.pop(0)

    def add(self, prefix, length):
        if self.left.get(length, 0) <= 0:
            return False
        key = (prefix & mask(length), length)
        if key in self.routes:
            return False
        self.routes[key] = self.generator.randrange(1, NH_LIMIT)
        self.left[length] -= 1
        return True

    def build(self):
        self.add(0, 0)
        self.place_sites()
        self.place_branches()
        self.place_loopbacks()
        self.place_links(30, 254, LINKS_30_PER_BLOCK)
        self.place_links(31, 250, LINKS_31_PER_BLOCK)
        self.place_splits()
        self.place_summaries()
        self.place_rest()
        assert all(count == 0 for count in self.left.values()), (self.vrf, self.left)
        return self.routes

    # Sites of /24 subnets numbered from the bottom
    def place_sites(self):
        while self.left[24] > 0:
            block = self.take_block()
            self.sites.append(block)
            count = min(self.generator.randint(*SITE_SUBNETS), self.left[24])
            span = min(SITE_USER_LIMIT, int(count / SITE_FILL) + 1)
            for position in sorted(self.generator.sample(range(span), count)):
                subnet = block | (position << 8)
                self.add(subnet, 24)
                self.user_subnets.append(subnet)

    # Branch blocks of /22 and /23 subnets
    def place_branches(self):
        while self.left[22] + self.left[23] > 0:
            block = self.take_block()
            offset = 0
            while offset < (1 << 16) and self.left[22] + self.left[23] > 0:
                length = 22 if self.generator.random() < self.left[22] / (self.left[22] + self.left[23]) else 23
                size = 1 << (32 - length)
                offset = (offset + size - 1) & ~(size - 1)
                if offset >= (1 << 16):
                    break
                if self.generator.random() < SITE_FILL:
                    self.add(block | offset, length)
                offset += size

    def site_for_infrastructure(self, index):
        if index < len(self.sites):
            return self.sites[index]
        return self.generator.choice(self.sites)

    # Loopback /32s in position 255 of each site, then below
    def place_loopbacks(self):
        index = 0
        while self.left[32] > 0:
            block = self.site_for_infrastructure(index)
            position = 255 - (index // max(1, len(self.sites))) * 8
            count = self.generator.randint(*LOOPBACKS_PER_BLOCK)
            for host in sorted(self.generator.sample(range(1, 255), min(count, 254))):
                self.add(block | (position << 8) | host, 32)
            index += 1

    # Point-to-point links from the bottom of a link subnet
    def place_links(self, length, top, per_block):
        index = 0
        step = 1 << (32 - length)
        while self.left[length] > 0:
            block = self.site_for_infrastructure(index)
            position = top - (index // max(1, len(self.sites))) * 8
            count = self.generator.randint(*per_block)
            for link in range(min(count, 256 // step)):
                self.add(block | (position << 8) | (link * step), length)
            index += 1

    # User /24s cut by a random binary partition
    def place_splits(self):
        lengths = range(25, 30)
        tries = 0
        while sum(self.left[length] for length in lengths) > 0 and tries < 100000:
            tries += 1
            subnet = self.generator.choice(self.user_subnets)
            self.split(subnet, 24)

    def split(self, prefix, length):
        if length >= 29 or (length >= 25 and self.generator.random() < 0.55):
            if self.generator.random() < 0.85:
                self.add(prefix, length)
            return
        half = 1 << (31 - length)
        self.split(prefix, length + 1)
        self.split(prefix | half, length + 1)

    # Aggregates over sites, then anywhere in the site space
    def place_summaries(self):
        for block in self.sites:
            if self.left[16] <= 0:
                break
            self.add(block, 16)
        for length in range(17, 22):
            attempts = 0
            while self.left[length] > 0 and attempts < 10000:
                attempts += 1
                block = self.generator.choice(self.sites)
                self.add(block | self.generator.randrange(1 << 16), length)
        for length in (8, 12, 13, 14, 15):
            attempts = 0
            while self.left[length] > 0 and attempts < 10000:
                attempts += 1
                block = self.generator.choice(self.sites)
                self.add(block, length)

    def place_rest(self):
        for length in sorted(self.left):
            attempts = 0
            while self.left[length] > 0:
                attempts += 1
                if attempts > 1000000:
                    sys.exit(f"gen_mix: VRF {self.vrf} cannot place /{length}")
                if length >= 17:
                    base = self.generator.choice(self.sites + self.space[:64])
                    self.add(base | self.generator.randrange(1 << 16), length)
                else:
                    self.add(self.generator.randrange(1, 224) << 24 | self.generator.randrange(1 << 24), length)


# -----------------------------------------------------------------------------
# Table, sample lookups and files
# -----------------------------------------------------------------------------


def build_table(count):
    generator = random.Random(SEEDS["capacity_mix"])
    lengths = sorted(LENGTH_PERCENT)
    per_vrf = apportion(count - NUM_VRF, VRF_WEIGHTS)
    table = []
    for vrf in range(NUM_VRF):
        shares = apportion(per_vrf[vrf], [LENGTH_PERCENT[length] for length in lengths])
        targets = dict(zip(lengths, shares))
        targets[0] = 1
        routes = VrfPlan(generator, vrf, targets).build()
        table += [(vrf, prefix, length, nh) for (prefix, length), nh in sorted(routes.items())]
    generator.shuffle(table)
    return table


def sample_lookups(table, count):
    generator = random.Random(SEEDS["capacity_lookups"])
    lookups = []
    for index in range(count):
        vrf, prefix, length, _ = generator.choice(table)
        if index % 4 == 3:
            address = (prefix & 0xFF000000) | generator.randrange(1 << 24)
        else:
            address = prefix | (generator.randrange(1 << 32) & ~mask(length) & 0xFFFFFFFF)
        lookups.append((vrf, address))
    return lookups


def command(seq, vrf, prefix, length, nh, opcode=OP_ADD, fallback=None):
    word = opcode | vrf << 4 | length << 8 | (seq & 0xFFFF) << 16 | prefix << 32 | nh << 64
    if fallback is not None:
        fallback_length, fallback_nh = fallback
        word |= fallback_length << 80 | 1 << 87 | fallback_nh << 88
    return word


# -----------------------------------------------------------------------------
# Churn after the load
# -----------------------------------------------------------------------------


class ChurnPlan:
    def __init__(self, table):
        self.generator = random.Random(SEEDS["capacity_churn"])
        mix = Churn("churn", vrfs=range(NUM_VRF))
        self.add_share = mix.add
        self.modify_share = mix.modify
        self.live = [dict() for _ in range(NUM_VRF)]
        self.by_length = [dict() for _ in range(NUM_VRF)]
        self.blocks = [set() for _ in range(NUM_VRF)]
        for vrf, prefix, length, nh in table:
            self.set(vrf, prefix, length, nh)
            if length >= 16:
                self.blocks[vrf].add(prefix & mask(16))
        self.blocks = [sorted(blocks) for blocks in self.blocks]
        self.recent = []

    def set(self, vrf, prefix, length, nh):
        if (prefix, length) not in self.live[vrf]:
            self.by_length[vrf].setdefault(length, []).append(prefix)
        self.live[vrf][(prefix, length)] = nh

    def remove(self, vrf, prefix, length):
        del self.live[vrf][(prefix, length)]
        self.by_length[vrf][length].remove(prefix)

    def fallback(self, vrf, prefix, length):
        for shorter in range(length - 1, -1, -1):
            nh = self.live[vrf].get((prefix & mask(shorter), shorter))
            if nh is not None:
                return shorter, nh
        return None

    def length(self):
        if self.generator.random() < CHURN_DEFAULT_SHARE:
            return 0
        return enterprise_length(self.generator)

    def new_prefix(self, vrf, length):
        while True:
            if length >= 16:
                address = self.generator.choice(self.blocks[vrf]) | self.generator.randrange(1 << 16)
            else:
                address = self.generator.randrange(1, 224) << 24 | self.generator.randrange(1 << 24)
            prefix = address & mask(length)
            if (prefix, length) not in self.live[vrf] and (vrf, prefix, length) not in self.recent:
                return prefix

    def loaded_prefix(self, vrf, length):
        choices = [
            prefix for prefix in self.by_length[vrf].get(length, []) if (vrf, prefix, length) not in self.recent
        ]
        return self.generator.choice(choices) if choices else None

    def pick(self, seq):
        # The default route is the only /0 of a VRF, so a recent one means a new draw
        while True:
            vrf = self.generator.randrange(NUM_VRF)
            draw = self.generator.random()
            length = self.length()
            nh = self.generator.randrange(1, NH_LIMIT)
            if length or (vrf, 0, 0) not in self.recent:
                break
        prefix = None if draw < self.add_share else self.loaded_prefix(vrf, length)
        if length == 0 and prefix is None and (0, 0) in self.live[vrf]:
            prefix = 0
        if prefix is None:
            kind, prefix = "add", self.new_prefix(vrf, length)
            word = command(seq, vrf, prefix, length, nh)
            self.set(vrf, prefix, length, nh)
        elif draw < self.add_share + self.modify_share:
            kind = "modify"
            word = command(seq, vrf, prefix, length, nh, OP_MODIFY)
            self.set(vrf, prefix, length, nh)
        else:
            kind = "delete"
            word = command(seq, vrf, prefix, length, 0, OP_DELETE, self.fallback(vrf, prefix, length))
            self.remove(vrf, prefix, length)
        self.recent = (self.recent + [(vrf, prefix, length)])[-CHURN_KEY_SPACING:]
        return kind, vrf, length, word


def churn_commands(plan, count):
    return [plan.pick(seq) for seq in range(count)]


# -----------------------------------------------------------------------------
# Burst of short entries beside a long one
# -----------------------------------------------------------------------------


def burst_commands(plan):
    """A /1 of VRF 0, then a /17 in the busiest site block of every other VRF.

    The /17 takes the upper half of the block, where the loopback /32s and the
    link /30s and /31s sit, so its merge rewrites chunk covers.
    """
    generator = random.Random(SEEDS["capacity_burst"])
    long_prefix = 0 if (0, 1) not in plan.live[0] else 0x80000000
    commands = [("add", 0, 1, command(0, 0, long_prefix, 1, generator.randrange(1, NH_LIMIT)))]
    for vrf in range(1, NUM_VRF):
        counts = Counter(prefix & mask(16) for prefix, length in plan.live[vrf] if length >= 17)
        block = max(sorted(counts), key=lambda key: counts[key])
        prefix = block | 0x8000 if (block | 0x8000, 17) not in plan.live[vrf] else block
        commands.append(("add", vrf, 17, command(vrf, vrf, prefix, 17, generator.randrange(1, NH_LIMIT))))
    return commands


def churn_text(commands):
    lines = ["Churn commands by kind and prefix length", ""]
    classes = ((0, 0), (1, 9), (10, 15), (16, 24), (25, 32))
    header = "  kind    " + "".join(f"{f'/{low}' if low == high else f'/{low}-/{high}':>9s}" for low, high in classes)
    lines.append(header + "    total")
    for kind in ("add", "modify", "delete"):
        counts = [
            sum(1 for name, _, length, _ in commands if name == kind and low <= length <= high)
            for low, high in classes
        ]
        lines.append(f"  {kind:8s}" + "".join(f"{count:9d}" for count in counts) + f"{sum(counts):9d}")
    lines.append(f"  total   {len(commands):{9 * len(classes) + 9}d}")
    return "\n".join(lines) + "\n"


def histogram_text(table):
    lines = ["Routes by prefix length", ""]
    by_length = {}
    for _, _, length, _ in table:
        by_length[length] = by_length.get(length, 0) + 1
    for length in sorted(by_length):
        lines.append(f"  /{length:<3d} {by_length[length]:7d}  {100.0 * by_length[length] / len(table):6.2f} %")
    lines += ["", "Routes by VRF", ""]
    by_vrf = [0] * NUM_VRF
    for vrf, _, _, _ in table:
        by_vrf[vrf] += 1
    for vrf in range(NUM_VRF):
        lines.append(f"  VRF {vrf:<3d} {by_vrf[vrf]:7d}  {100.0 * by_vrf[vrf] / len(table):6.2f} %")
    lines.append(f"  total   {len(table):7d}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Enterprise route mix for the capacity run")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--routes", type=int, default=ROUTES)
    parser.add_argument("--lookups", type=int, default=LOOKUPS)
    parser.add_argument("--loaded", type=int, help="routes the run sends, where the lookups are drawn from")
    parser.add_argument("--churn", type=int, default=0, help="churn commands after the load")
    parser.add_argument("--burst", action="store_true", help="short entries of 15 VRFs beside a /1 after the churn")
    arguments = parser.parse_args()

    if arguments.routes > ROUTES or arguments.routes < 4 * NUM_VRF:
        sys.exit(f"gen_mix: --routes must lie between {4 * NUM_VRF} and {ROUTES}")
    loaded = arguments.loaded or arguments.routes
    if not 1 <= loaded <= arguments.routes:
        sys.exit("gen_mix: --loaded must lie between 1 and --routes")

    table = build_table(arguments.routes)
    keys = {(vrf, prefix, length) for vrf, prefix, length, _ in table}
    if len(keys) != len(table):
        sys.exit("gen_mix: duplicate route")

    # One command a line with seq equal to the line number, then {vrf, addr} a line
    arguments.out.mkdir(parents=True, exist_ok=True)
    with open(arguments.out / "routes.hex", "w") as routes:
        for seq, (vrf, prefix, length, nh) in enumerate(table):
            routes.write(f"{command(seq, vrf, prefix, length, nh):032x}\n")
    with open(arguments.out / "lookups.hex", "w") as lookups:
        for vrf, address in sample_lookups(table[:loaded], arguments.lookups):
            lookups.write(f"{vrf << 32 | address:09x}\n")
    text = histogram_text(table)

    # Churn commands with seq equal to the line number
    plan = ChurnPlan(table[:loaded])
    if arguments.churn:
        commands = churn_commands(plan, arguments.churn)
        with open(arguments.out / "churn.hex", "w") as churn:
            for _, _, _, word in commands:
                churn.write(f"{word:032x}\n")
        text += "\n" + churn_text(commands)
    if arguments.burst:
        commands = burst_commands(plan)
        with open(arguments.out / "burst.hex", "w") as burst:
            for _, _, _, word in commands:
                burst.write(f"{word:032x}\n")
        text += "\nBurst after the churn\n\n" + "".join(
            f"  VRF {vrf:<3d} {word >> 56 & 255}.{word >> 48 & 255}.{word >> 40 & 255}.{word >> 32 & 255}/{length}\n"
            for _, vrf, length, word in commands
        )
    (arguments.out / "mix.txt").write_text(text)


if __name__ == "__main__":
    main()
