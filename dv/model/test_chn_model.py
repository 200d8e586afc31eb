# =============================================================================
# test_chn_model.py : self-checks of the reference model
# =============================================================================

from chn_model import (
    CODE_FULL,
    CODE_OK,
    CODE_QUOTA,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    DeltaEntries,
    NextHopPortTable,
    PoolState,
    RouteTable,
    Status,
    charge,
    hold_pages,
    is_malformed,
    rpf_verdict,
)


def route(opcode, length, prefix, nh=0, vrf=0):
    return Command(opcode=opcode, vrf=vrf, length=length, prefix=prefix, nh=nh)


def test_commit_rule():
    table = RouteTable()
    table.commit(100, route(OP_ADD, 8, 0x0A000000, 5))
    assert table.lookup(0, 0x0A010203, 100) == (False, 0, 0)
    assert table.lookup(0, 0x0A010203, 101) == (True, 5, 8)


def test_longest_prefix_and_default():
    table = RouteTable()
    table.commit(1, route(OP_ADD, 0, 0, 1))
    table.commit(2, route(OP_ADD, 16, 0x0A010000, 2))
    table.commit(3, route(OP_ADD, 24, 0x0A010200, 3))
    assert table.lookup(0, 0x0A010203) == (True, 3, 24)
    assert table.lookup(0, 0x0A01FF00) == (True, 2, 16)
    assert table.lookup(0, 0xC0000000) == (True, 1, 0)
    assert table.lookup(1, 0x0A010203) == (False, 0, 0)


def test_modify_and_delete():
    table = RouteTable()
    table.commit(1, route(OP_ADD, 16, 0x0A010000, 2))
    table.commit(5, route(OP_MODIFY, 16, 0x0A010000, 7))
    table.commit(9, route(OP_DELETE, 16, 0x0A010000))
    assert table.lookup(0, 0x0A010000, 5) == (True, 2, 16)
    assert table.lookup(0, 0x0A010000, 6) == (True, 7, 16)
    assert table.lookup(0, 0x0A010000, 10) == (False, 0, 0)


def test_fallback():
    table = RouteTable()
    table.commit(1, route(OP_ADD, 0, 0, 1))
    table.commit(2, route(OP_ADD, 8, 0x0A000000, 2))
    table.commit(3, route(OP_ADD, 24, 0x0A010200, 3))
    assert table.fallback(0, 0x0A010200, 24) == (1, 8, 2)
    assert table.fallback(0, 0x0A000000, 8) == (1, 0, 1)
    assert table.fallback(0, 0, 0) == (0, 0, 0)


def test_malformed():
    good = route(OP_ADD, 24, 0x0A010200, 3)
    assert not is_malformed(good, 0x3, 2)
    assert is_malformed(route(4, 24, 0x0A010200), 0x3, 2)
    assert is_malformed(route(OP_ADD, 33, 0x0A010200), 0x3, 2)
    assert not is_malformed(route(OP_ADD, 23, 0x0A010200), 0x3, 2)
    assert is_malformed(route(OP_ADD, 22, 0x0A010200), 0x3, 2)
    assert is_malformed(route(OP_ADD, 24, 0x0A010200, vrf=2), 0x3, 2)
    assert is_malformed(route(OP_ADD, 24, 0x0A010200, vrf=1), 0x1, 2)
    bad_fallback = Command(OP_DELETE, 0, 24, 0x0A010200, fb_valid=1, fb_len=24)
    assert is_malformed(bad_fallback, 0x3, 2)
    default_delete = Command(OP_DELETE, 0, 0, 0, fb_valid=1, fb_len=0)
    assert is_malformed(default_delete, 0x3, 2)


def test_encoding():
    command = Command(OP_DELETE, 1, 20, 0x0A010000, nh=0, seq=0xBEEF, fb_valid=1, fb_len=12, fb_nh=0x2ABC)
    word = command.encode()
    assert word & 0xF == 3 and (word >> 4) & 0xF == 1 and (word >> 8) & 0x3F == 20
    assert (word >> 16) & 0xFFFF == 0xBEEF and (word >> 32) & 0xFFFFFFFF == 0x0A010000
    assert (word >> 87) & 1 == 1 and (word >> 80) & 0x3F == 12 and (word >> 88) & 0x3FFF == 0x2ABC
    assert Command.decode(word) == command
    assert Status.decode(0x0002_1234) == Status(0x1234, 2, 0)


def test_charges():
    assert charge(0) == (0, 0, 0, 0, 0)
    assert charge(1) == (512, 0, 0, 0, 0)
    assert charge(9) == (2, 0, 0, 0, 0)
    assert charge(16) == (8, 0, 0, 0, 0)
    assert charge(24) == (8, 4, 32, 0, 0)
    assert charge(32) == (8, 4, 32, 4, 32)


def test_holds():
    assert hold_pages(0) == (0, 0, 0, 0, 0)
    assert [hold_pages(length)[0] for length in range(1, 7)] == [32, 16, 8, 4, 2, 1]
    assert hold_pages(9) == (1, 0, 0, 0, 0)
    assert hold_pages(16) == (1, 0, 0, 0, 0)
    assert hold_pages(17) == hold_pages(24) == (1, 1, 1, 0, 0)
    assert hold_pages(25) == hold_pages(32) == (1, 1, 1, 1, 1)


def two_vrfs(free=(63, 256, 32, 256, 16)):
    zero = [[0] * 5 for _ in range(2)]
    maximum = [[1024, 1024, 2048, 1024, 1024] for _ in range(2)]
    return PoolState([row[:] for row in zero], [row[:] for row in zero], [row[:] for row in zero], maximum,
                     list(free))


def test_quota_at_the_limit():
    state = two_vrfs()
    state.owned[0][2] = 3
    state.maximum[0][2] = 4 * 64
    assert state.decide(0, 24) == CODE_OK
    state.grant(0, 24)
    assert state.decide(0, 24) == CODE_QUOTA
    assert state.decide(0, 16) == CODE_OK
    assert state.decide(1, 24) == CODE_OK
    state.maximum[0][2] = 5 * 64 - 1
    assert state.decide(0, 24) == CODE_QUOTA


def test_full_with_minimums():
    state = two_vrfs(free=(63, 256, 3, 256, 16))
    assert state.decide(0, 24) == CODE_OK
    state.grant(0, 24)
    assert state.decide(0, 24) == CODE_OK
    state.grant(0, 24)
    assert state.decide(1, 24) == CODE_FULL
    assert state.decide(1, 16) == CODE_OK
    state = two_vrfs(free=(63, 256, 3, 256, 16))
    state.minimum[1][2] = 130
    state.owned[1][2] = 1
    assert state.unmet_minimum(1, 2) == 2
    assert state.decide(0, 24) == CODE_FULL
    assert state.decide(1, 24) == CODE_OK
    state.grant(1, 24)
    assert state.decide(1, 24) == CODE_OK
    state.grant(1, 24)
    assert state.decide(1, 24) == CODE_FULL


def test_registers_to_pages():
    usage = [[(64 << 16) | 32, 4, (64 << 16) | 128, 0, 0], [0] * 5]
    limits = [[(1024 << 16) | 16] * 5, [1024 << 16] * 5]
    state = PoolState.from_registers(usage, limits, [1008, 1020, 1920, 1024, 1024])
    assert state.owned[0] == [2, 1, 2, 0, 0]
    assert state.held[0] == [4, 0, 1, 0, 0]
    assert state.free == [63, 255, 30, 256, 16]
    assert state.unmet_minimum(0, 0) == 0 and state.unmet_minimum(0, 1) == 3


def test_rpf():
    ports = NextHopPortTable()
    ports.write(10, 7, 1, 3)
    assert rpf_verdict(False, True, 8, 7, 0, ports, 5)
    assert not rpf_verdict(False, True, 0, 7, 0, ports, 5)
    assert not rpf_verdict(True, True, 8, 7, 3, ports, 10)
    assert rpf_verdict(True, True, 8, 7, 3, ports, 11)
    assert not rpf_verdict(True, True, 8, 7, 2, ports, 11)


# -----------------------------------------------------------------------------
# Delta entries
# -----------------------------------------------------------------------------


def fill_shared(entries, vrf, count, first=0x100):
    """Deletes of distinct /9s of one VRF, each expected ok."""
    for index in range(count):
        assert entries.decide(route(OP_DELETE, 9, (first + index) << 23, vrf=vrf)) == CODE_OK


def test_adds_keep_the_eighth_reserved_entry():
    entries = DeltaEntries(2)
    assert entries.shared == 240
    for index in range(7):
        assert entries.kind(route(OP_ADD, 9, index << 23, 1, vrf=1)) == "reserved"
        entries.decide(route(OP_ADD, 9, index << 23, 1, vrf=1))
    assert entries.kind(route(OP_ADD, 9, 7 << 23, 1, vrf=1)) == "shared"
    assert entries.kind(route(OP_DELETE, 9, 7 << 23, vrf=1)) == "reserved"
    assert entries.reserved_used == [0, 7] and entries.occupancy == 7


def test_delete_after_another_vrf_took_the_last_shared_entry():
    entries = DeltaEntries(2)
    for index in range(9):
        assert entries.decide(route(OP_ADD, 9, index << 23, 1, vrf=1)) == CODE_OK
    assert entries.reserved_used[1] == 7 and entries.shared_used == 2

    # VRF 0 deletes until its eighth reserved entry and every shared one are taken
    fill_shared(entries, 0, 8 + 238)
    assert entries.shared_free == 0 and entries.occupancy == 256 - 1
    assert entries.decide(route(OP_DELETE, 9, 0x1FF << 23, vrf=0)) == CODE_FULL
    assert entries.decide(route(OP_ADD, 9, 0x1FE << 23, 1, vrf=1)) == CODE_FULL

    # VRF 1 still deletes into its eighth reserved entry, which the adds kept back
    assert entries.decide(route(OP_DELETE, 9, 0x1FF << 23, vrf=1)) == CODE_OK
    assert entries.occupancy == 256
    assert entries.decide(route(OP_DELETE, 9, 0x1FE << 23, vrf=1)) == CODE_FULL


def test_last_shared_entry_kept_for_deletes():
    entries = DeltaEntries(2)
    fill_shared(entries, 0, 8 + 239)
    assert entries.shared_free == 1
    assert entries.decide(route(OP_ADD, 16, 0x0A010000, 1, vrf=0)) == CODE_FULL
    assert entries.decide(route(OP_DELETE, 16, 0x0A010000, vrf=0)) == CODE_OK
    assert entries.shared_free == 0


def test_overwrite_and_retire():
    entries = DeltaEntries(2)
    add24 = route(OP_ADD, 24, 0x0A010200, 1)
    assert entries.decide(add24) == CODE_OK and entries.occupancy == 1
    assert entries.kind(route(OP_MODIFY, 24, 0x0A010200, 2)) == "overwrite"
    assert entries.decide(route(OP_MODIFY, 24, 0x0A010200, 2)) == CODE_OK and entries.occupancy == 1

    # A key in merge takes a new entry
    entries.take(add24.key)
    assert entries.decide(route(OP_MODIFY, 24, 0x0A010200, 3)) == CODE_OK and entries.occupancy == 2
    entries.retire(add24.key)
    assert entries.occupancy == 1 and entries.reserved_used == [1, 0]


def test_refused_entry_released():
    entries = DeltaEntries(2)
    add24 = route(OP_ADD, 24, 0x0A010200, 1, vrf=1)
    assert entries.decide(add24) == CODE_OK and entries.occupancy == 1
    entries.refuse(add24)
    assert entries.occupancy == 0 and entries.reserved_used == [0, 0]


def test_memory_check_after_the_entry():
    entries = DeltaEntries(2)
    state = two_vrfs()
    state.maximum[1][2] = 0
    assert entries.decide_with_pools(route(OP_ADD, 24, 0x0A010200, 1, vrf=1), state) == CODE_QUOTA
    assert entries.occupancy == 0 and state.held[1] == [0, 0, 0, 0, 0]
    assert entries.decide_with_pools(route(OP_ADD, 24, 0x0A010200, 1, vrf=0), state) == CODE_OK
    assert entries.occupancy == 1 and state.held[0] == [1, 1, 1, 0, 0]
    assert entries.decide_with_pools(route(OP_DELETE, 24, 0x0A010200, vrf=1), state) == CODE_OK
    assert entries.occupancy == 2
