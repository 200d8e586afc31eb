# =============================================================================
# test_chn_ecmp_model.py : self-checks of the ECMP reference model
# =============================================================================

import random

from chn_ecmp_model import (
    CODE_ABSENT,
    CODE_EXISTS,
    CODE_FULL,
    CODE_LIMIT,
    CODE_MALFORMED,
    CODE_OK,
    DEFAULT_GROUP_BASE,
    UNITS,
    Command,
    RegisterMap,
    Registers,
    Regions,
    Resolver,
    Status,
    Tables,
    add,
    add_member,
    count_pass,
    create,
    destroy,
    malformed_reason,
    remove,
    remove_member,
    replace,
    replace_member,
)
from chn_ecmp_model import registers as reg

SIX_MEMBERS = [100, 101, 102, 103, 104, 105, 106]


def members_of(buckets):
    return [member for member, _ in count_pass(buckets)]


def counts_of(buckets):
    return [count for _, count in count_pass(buckets)]


def six_member_group():
    """ADD 100 to 106, then REMOVE 106, leaves counts 11, 11, 11, 11, 10, 10."""
    buckets = [None] * 64
    for member in SIX_MEMBERS:
        buckets = add_member(buckets, member).buckets
    return remove_member(buckets, SIX_MEMBERS[-1]).buckets


def run(tables, command):
    return tables.execute(command, malformed=malformed_reason(command.encode(), 1, DEFAULT_GROUP_BASE) is not None)


# -----------------------------------------------------------------------------
# Rebalance rule
# -----------------------------------------------------------------------------


def test_worked_example():
    buckets = six_member_group()
    assert counts_of(buckets) == [11, 11, 11, 11, 10, 10]
    members = members_of(buckets)
    rewrite = remove_member(buckets, members[0])
    assert rewrite.targets == [0, 13, 13, 13, 13, 12]
    receivers = [members.index(rewrite.buckets[bucket]) for bucket in rewrite.written]
    assert rewrite.written == [bucket for bucket, holder in enumerate(buckets) if holder == members[0]]
    assert receivers == [1, 1, 2, 2, 3, 3, 4, 4, 4, 5, 5]
    assert counts_of(rewrite.buckets) == [13, 13, 13, 13, 12]


def test_first_member_takes_every_bucket():
    rewrite = add_member([None] * 128, 7)
    assert rewrite.buckets == [7] * 128
    assert len(rewrite.written) == 128


def test_second_member_takes_the_low_half():
    buckets = add_member([None] * 64, 7).buckets
    rewrite = add_member(buckets, 8)
    assert rewrite.written == list(range(32))
    assert members_of(rewrite.buckets) == [8, 7]


def test_remove_every_member_of_one_bucket():
    """Review case EC-1: 64 members of one bucket each, first-seen and last-seen removed."""
    buckets = [None] * 64
    for member in range(64):
        buckets = add_member(buckets, 1000 + member).buckets
    assert counts_of(buckets) == [1] * 64
    for position in (0, 63):
        member = members_of(buckets)[position]
        rewrite = remove_member(buckets, member)
        assert sum(rewrite.targets) == 64
        assert len(rewrite.written) == 1
        assert member not in rewrite.buckets and None not in rewrite.buckets
        assert sorted(counts_of(rewrite.buckets)) == [1] * 62 + [2]
        assert counts_of(rewrite.buckets)[0] == 2


def test_remove_last_member_empties():
    buckets = add_member([None] * 64, 5).buckets
    rewrite = remove_member(buckets, 5)
    assert rewrite.buckets == [None] * 64
    assert len(rewrite.written) == 64


def test_replace_keeps_counts():
    buckets = six_member_group()
    member = members_of(buckets)[2]
    rewrite = replace_member(buckets, member, 900)
    assert counts_of(rewrite.buckets) == counts_of(buckets)
    assert len(rewrite.written) == 11
    assert all(rewrite.buckets[bucket] == 900 for bucket in rewrite.written)


def test_minimum_disruption_random():
    """Every change writes the minimum and leaves every other bucket alone."""
    generator = random.Random(5)
    for size in (64, 128, 256, 512, 1024, 2048, 4096):
        buckets = [None] * size
        next_member = 1
        for _ in range(120):
            members = members_of(buckets)
            choice = generator.random()
            if not members or (choice < 0.5 and len(members) < 64):
                rewrite = add_member(buckets, next_member)
                expected = size // (len(members) + 1)
                next_member += 1
            elif choice < 0.8:
                member = generator.choice(members)
                rewrite = remove_member(buckets, member)
                expected = buckets.count(member)
            else:
                member = generator.choice(members)
                rewrite = replace_member(buckets, member, next_member)
                expected = buckets.count(member)
                next_member += 1
            changed = [bucket for bucket in range(size) if rewrite.buckets[bucket] != buckets[bucket]]
            assert changed == rewrite.written
            assert len(changed) == expected
            counts = counts_of(rewrite.buckets)
            if counts:
                assert max(counts) - min(counts) <= 1
                assert sum(counts) == size
            buckets = rewrite.buckets


# -----------------------------------------------------------------------------
# Commands, refusals and regions
# -----------------------------------------------------------------------------


def test_encode_decode():
    command = replace(1023, 0x1234, 0x2345)
    command.seq = 0xBEEF
    word = command.encode()
    assert word & 0xF == 5 and (word >> 16) & 0xFFFF == 0xBEEF and (word >> 32) & 0xFFFF == 1023
    assert (word >> 64) & 0x3FFF == 0x1234 and (word >> 80) & 0x3FFF == 0x2345
    assert Command.decode(word) == command
    assert Status.decode(Status(7, CODE_FULL).encode()) == Status(7, CODE_FULL)


def test_malformed_rules():
    base = DEFAULT_GROUP_BASE
    good = [create(3, 64), create(3, 4096), destroy(1023), add(0, 0x3BFF), remove(0, 0x3C00), replace(0, 0x3C00, 5)]
    for command in good:
        assert malformed_reason(command.encode(), 1, base) is None, command
    bad = [
        Command(0, group=1),
        Command(6, group=1),
        Command(15, group=1),
        create(1024, 64),
        create(0xFFFF, 64),
        create(0, 32),
        create(0, 96),
        create(0, 8192),
        create(0, 0),
        add(0, 0x3C00),
        add(0, 0x3FFF),
        replace(0, 5, 0x3C05),
        Command(2, group=1, buckets=64),
        Command(3, group=1, member=5, buckets=64),
        Command(3, group=1, member=5, new_member=6),
        Command(1, group=1, buckets=64, member=1),
        Command(4, group=1, member=5, new_member=1),
    ]
    for command in bad:
        assert malformed_reason(command.encode(), 1, base) is not None, command
    for bit in list(range(4, 16)) + [78, 79] + list(range(94, 128)):
        assert malformed_reason(add(0, 5).encode() | 1 << bit, 1, base) == "reserved bit"
    assert malformed_reason(add(0, 5).encode(), 2, base) is not None
    assert malformed_reason(add(0, 0x0400).encode(), 1, 0x0400) is not None
    assert malformed_reason(add(0, 0x3C00).encode(), 1, 0x0400) is None


def test_refusal_order():
    tables = Tables()
    assert run(tables, destroy(1)).code == CODE_ABSENT
    assert run(tables, add(1, 5)).code == CODE_ABSENT
    assert run(tables, remove(1, 5)).code == CODE_ABSENT
    assert run(tables, replace(1, 5, 5)).code == CODE_ABSENT
    assert run(tables, create(1, 64)).code == CODE_OK
    assert run(tables, create(1, 4096)).code == CODE_EXISTS
    assert run(tables, remove(1, 5)).code == CODE_ABSENT
    assert run(tables, add(1, 5)).code == CODE_OK
    assert run(tables, add(1, 5)).code == CODE_EXISTS
    assert run(tables, replace(1, 6, 5)).code == CODE_ABSENT
    assert run(tables, replace(1, 5, 5)).code == CODE_EXISTS
    for member in range(6, 69):
        assert run(tables, add(1, member)).code == CODE_OK
    assert run(tables, add(1, 5)).code == CODE_EXISTS
    assert run(tables, add(1, 200)).code == CODE_LIMIT
    assert run(tables, create(1, 64)).code == CODE_EXISTS
    before = tables.view(1)
    for command in (add(1, 200), add(1, 7), remove(1, 200), replace(1, 7, 8), replace(1, 300, 301)):
        outcome = run(tables, command)
        assert outcome.code != CODE_OK and not outcome.changed
        assert tables.view(1) == before
    assert run(tables, add(1, 0x3C05)).code == CODE_MALFORMED


def test_regions_lowest_aligned():
    regions = Regions()
    assert regions.allocate(64) == 0
    assert regions.allocate(128) == 2
    assert regions.allocate(64) == 1
    assert regions.allocate(256) == 4
    regions.release(2, 128)
    assert regions.allocate(64) == 2
    assert regions.allocate(128) == 8
    assert regions.free_buckets == (UNITS - 9) * 64


def test_regions_smallest_block():
    """A lone free unit is taken before a pair is split."""
    regions = Regions()
    for unit in range(UNITS):
        assert regions.allocate(64) == unit
    for unit in (0, 1, 5):
        regions.release(unit, 64)
    assert regions.allocate(64) == 5
    assert regions.allocate(128) == 0
    assert regions.allocate(64) is None


def test_every_group_at_64_then_mixed():
    """Review case EC-3: 1,024 groups of 64 buckets fill the table exactly."""
    tables = Tables()
    for group in range(1024):
        assert run(tables, create(group, 64)).code == CODE_OK
    assert tables.free_buckets == 0 and tables.active_groups == 1024
    assert run(tables, create(0, 64)).code == CODE_EXISTS
    assert run(tables, destroy(5)).code == CODE_OK
    assert run(tables, create(5, 128)).code == CODE_FULL
    assert run(tables, destroy(4)).code == CODE_OK
    assert run(tables, create(5, 128)).code == CODE_OK
    assert tables.view(5).base == 4
    assert run(tables, create(4, 64)).code == CODE_FULL
    for group in range(64, 128):
        assert run(tables, destroy(group)).code == CODE_OK
    assert run(tables, create(4, 4096)).code == CODE_OK
    assert tables.view(4).base == 64
    assert tables.free_buckets == 0


# -----------------------------------------------------------------------------
# Commit rule and lookups
# -----------------------------------------------------------------------------


def frame(command, seq):
    command.seq = seq
    return [command.encode()]


def test_commit_rule():
    model = Resolver()
    nh = DEFAULT_GROUP_BASE + 3
    model.transfer(10, frame(create(3, 64), 1))
    assert model.results(nh, 0, 50) == {(0, 1, 0)}
    assert model.status(100, 1, CODE_OK)[1] is None
    model.transfer(110, frame(add(3, 77), 2))
    assert model.results(nh, 0, 100) == {(0, 1, 0)}
    assert model.results(nh, 0, 111) == {(0, 1, 0), (1, 1, 77)}
    assert model.status(300, 2, CODE_OK)[1] is None
    assert model.results(nh, 0, 300) == {(0, 1, 0), (1, 1, 77)}
    assert model.results(nh, 0, 301) == {(1, 1, 77)}
    assert model.results(nh, 0, 200) == {(0, 1, 0), (1, 1, 77)}
    assert model.results(nh, 0, 105) == {(0, 1, 0)}
    assert model.results(5, 9, 10) == {(1, 0, 5)}
    assert model.results(DEFAULT_GROUP_BASE + 4, 9, 400) == {(0, 1, 0)}


def test_status_order_and_code():
    model = Resolver()
    model.transfer(1, frame(destroy(3), 1))
    model.transfer(2, frame(create(3, 64), 2))
    assert model.status(5, 2, CODE_OK)[1] is not None
    assert model.status(6, 2, CODE_EXISTS)[1] is not None
    assert model.status_counts[CODE_EXISTS] == 1


def test_register_rules():
    registers = RegisterMap()
    assert registers[reg.ID].reset == 0x45434D50
    assert registers[reg.FREE_BUCKETS].reset == 65536
    assert registers.refused(reg.GROUP_BASE, 0x0400, 0xF, 0x3C00) is False
    assert registers.refused(reg.GROUP_BASE, 0x0401, 0xF, 0x3C00) is True
    assert registers.refused(reg.GROUP_BASE, 0x0401, 0x2, 0x3C00) is False
    assert registers.refused(reg.MAINT_SHARE, 1, 0xF, 8) is True
    assert registers.refused(reg.MAINT_SHARE, 0x100, 0x2, 8) is False
    assert registers.refused(reg.port_weight(3), 0, 0x1, 1) is True
    assert registers.refused(reg.port_weight(3), 0, 0x2, 1) is False
    assert registers.refused(reg.lookups(1), 5, 0x0, 0) is False
    assert registers.refused(reg.ID, 0, 0x0, 0) is True
    assert all(registers.refused(address, 0, 0xF, 0) for address in registers.unmapped_samples())


def test_destroy_then_create_reuses_the_region():
    model = Resolver()
    nh = DEFAULT_GROUP_BASE + 8
    model.transfer(1, frame(create(8, 256), 1))
    model.transfer(2, frame(add(8, 31), 2))
    model.status(40, 1, CODE_OK)
    model.status(80, 2, CODE_OK)
    base = model.current(8).base
    model.transfer(90, frame(destroy(8), 3))
    model.transfer(91, frame(create(9, 256), 4))
    assert model.current(9).base == base
    assert model.results(nh, 3, 95) == {(1, 1, 31), (0, 1, 0)}
    model.status(120, 3, CODE_OK)
    assert model.results(nh, 3, 121) == {(0, 1, 0)}
    assert model.results(DEFAULT_GROUP_BASE + 9, 3, 121) == {(0, 1, 0)}


def test_command_not_yet_transferred_is_not_seen():
    model = Resolver()
    nh = DEFAULT_GROUP_BASE + 2
    model.transfer(10, frame(create(2, 64), 1))
    model.status(50, 1, CODE_OK)
    model.transfer(60, frame(add(2, 9), 2))
    assert model.results(nh, 0, 60) == {(0, 1, 0)}
    assert model.results(nh, 0, 61) == {(0, 1, 0), (1, 1, 9)}


def test_register_writes():
    registers = Registers(RegisterMap())
    assert registers.write(reg.MAINT_SHARE, 0x1234, 0x1) == 0x14
    assert registers.write(reg.GROUP_BASE, 0xFFFF0800, 0xF) == 0x0800
    assert registers.write(reg.ID, 5, 0xF) is None
