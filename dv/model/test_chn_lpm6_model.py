# =============================================================================
# test_chn_lpm6_model.py : self-checks of the IPv6 reference model
# =============================================================================

import ipaddress
import random

from chn_lpm6_model import (
    CODE_FULL,
    CODE_MALFORMED,
    CODE_OK,
    CODE_QUOTA,
    NUM_POOLS,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    DeltaTable,
    PoolBounds,
    PoolState,
    RegisterMap,
    Registers,
    RouteTable,
    StatusRules,
    hold_pages,
    is_malformed,
    malformed_reason,
    pool_pages,
    prefix_mask,
    stage_of_len,
)
from chn_lpm6_model import registers as reg
from chn_lpm6_model.pools import chunk_pool, leaf_pool, max_pages, min_pages


def net(text):
    network = ipaddress.IPv6Network(text)
    return network.prefixlen, int(network.network_address)


def addr(text):
    return int(ipaddress.IPv6Address(text))


def route(opcode, text, nh=0, vrf=0):
    length, prefix = net(text)
    return Command(opcode=opcode, vrf=vrf, length=length, prefix=prefix, nh=nh)


# -----------------------------------------------------------------------------
# Route table
# -----------------------------------------------------------------------------


def test_commit_rule():
    table = RouteTable()
    table.commit(100, route(OP_ADD, "2001:db8:1::/48", 5))
    assert table.lookup(0, addr("2001:db8:1::7"), 100) == (False, 0, 0)
    assert table.lookup(0, addr("2001:db8:1::7"), 101) == (True, 5, 48)


def test_longest_match_over_128_bits():
    table = RouteTable()
    table.commit(1, route(OP_ADD, "::/0", 1))
    table.commit(2, route(OP_ADD, "2001:db8::/32", 2))
    table.commit(3, route(OP_ADD, "2001:db8:1::/48", 3))
    table.commit(4, route(OP_ADD, "2001:db8:1:100::/64", 4))
    table.commit(5, route(OP_ADD, "2001:db8:1:100::1/128", 5))
    table.commit(6, route(OP_ADD, "2001:db8:1:100::2/127", 6))
    assert table.lookup(0, addr("2001:db8:1:100::1")) == (True, 5, 128)
    assert table.lookup(0, addr("2001:db8:1:100::3")) == (True, 6, 127)
    assert table.lookup(0, addr("2001:db8:1:100::4")) == (True, 4, 64)
    assert table.lookup(0, addr("2001:db8:1:1ff::1")) == (True, 3, 48)
    assert table.lookup(0, addr("2001:db8:2::1")) == (True, 2, 32)
    assert table.lookup(0, addr("3000::")) == (True, 1, 0)
    assert table.lookup(1, addr("2001:db8:1:100::1")) == (False, 0, 0)


def test_modify_delete_and_history():
    table = RouteTable()
    table.commit(1, route(OP_ADD, "2001:db8:1::/48", 2))
    table.commit(5, route(OP_MODIFY, "2001:db8:1::/48", 7))
    table.commit(9, route(OP_DELETE, "2001:db8:1::/48"))
    target = addr("2001:db8:1::9")
    assert table.lookup(0, target, 5) == (True, 2, 48)
    assert table.lookup(0, target, 6) == (True, 7, 48)
    assert table.lookup(0, target, 10) == (False, 0, 0)
    assert table.count(0, 6) == 1 and table.count(0) == 0


def test_fallback():
    table = RouteTable()
    table.commit(1, route(OP_ADD, "::/0", 1))
    table.commit(2, route(OP_ADD, "2001:db8:1::/48", 2))
    table.commit(3, route(OP_ADD, "2001:db8:1:100::/64", 3))
    assert table.fallback(0, *reversed(net("2001:db8:1:100::/64"))) == (1, 48, 2)
    assert table.fallback(0, *reversed(net("2001:db8:1::/48"))) == (1, 0, 1)
    assert table.fallback(0, 0, 0) == (0, 0, 0)


def test_route_count():
    table = RouteTable()
    assert table.count(0) == 0
    table.commit(1, route(OP_ADD, "2080::/9", 1))
    table.commit(2, route(OP_ADD, "20c0::/12", 2))
    table.commit(3, route(OP_ADD, "::/0", 3))
    table.commit(4, route(OP_MODIFY, "20c0::/12", 4))
    assert table.count(0) == 3 and table.count(1) == 0
    table.commit(5, route(OP_DELETE, "20c0::/12"))
    table.commit(6, route(OP_DELETE, "2001:db8::/32"))
    assert table.count(0) == 2 and table.count(0, 4) == 3
    for text in ("2080::/9", "::/0"):
        table.commit(7, route(OP_DELETE, text))
    assert table.count(0) == 0


def test_prefix_mask():
    assert prefix_mask(0) == 0
    assert prefix_mask(128) == (1 << 128) - 1
    assert prefix_mask(64) == ((1 << 64) - 1) << 64


def test_delta_rule_matches_longest_match():
    """Pending entries with rewritten fallbacks give the longest match at every step."""
    generator = random.Random(0x6EED0901)
    base = addr("2001:db8:1::")
    lengths = (0, 32, 48, 56, 64, 120, 127, 128)
    table = RouteTable()
    delta = DeltaTable()
    for step in range(3000):
        length = generator.choice(lengths)
        prefix = (base | generator.getrandbits(16) << 56 | generator.randrange(4)) & prefix_mask(length)
        if generator.random() < 0.55:
            command = Command(OP_ADD, 0, length, prefix, generator.randrange(1, 1 << 14))
        else:
            command = Command(OP_DELETE, 0, length, prefix)
            command.fb_valid, command.fb_len, command.fb_nh = table.fallback(0, prefix, length)
        table.commit(step, command)
        delta.commit(command)
        while delta.entries and generator.random() < 0.4:
            delta.retire(generator.randrange(len(delta.entries)))
        for _ in range(4):
            target = (prefix | generator.getrandbits(128 - length)) if length < 128 else prefix
            if generator.random() < 0.3:
                target = base | generator.getrandbits(80)
            assert delta.lookup(0, target) == table.lookup(0, target), (step, hex(target))


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------


def test_encode_decode():
    command = Command(OP_DELETE, 1, 64, addr("2001:db8:1:100::"), 0x1234, seq=0xBEEF, fb_valid=1, fb_len=48, fb_nh=0x2AAA)
    beat0, beat1 = command.beats()
    assert beat0 & 0xF == OP_DELETE and (beat0 >> 4) & 0xF == 1 and (beat0 >> 8) & 0xFF == 64
    assert (beat0 >> 16) & 0xFFFF == 0xBEEF and (beat0 >> 32) & 0x3FFF == 0x1234
    assert (beat0 >> 48) & 0xFF == 48 and (beat0 >> 56) & 1 == 1 and (beat0 >> 58) & 0x3FFF == 0x2AAA
    assert Command.decode(beat0, beat1) == command
    assert len(command.to_bytes()) == 32


def test_malformed_cases():
    good = route(OP_ADD, "2001:db8:1::/48", 3)
    assert not is_malformed(good, 0x3, 2)
    for opcode in (0, 4, 15):
        assert is_malformed(Command(opcode, 0, 48, good.prefix), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 0, 129, 0), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 0, 255, 0), 0x3, 2)
    assert not is_malformed(Command(OP_ADD, 0, 128, (1 << 128) - 1), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 0, 127, 1), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 0, 0, 1 << 127), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 2, 48, good.prefix), 0x3, 2)
    assert is_malformed(Command(OP_ADD, 1, 48, good.prefix), 0x1, 2)
    assert is_malformed(Command(OP_DELETE, 0, 48, good.prefix, fb_valid=1, fb_len=48), 0x3, 2)
    assert is_malformed(Command(OP_DELETE, 0, 0, 0, fb_valid=1, fb_len=0), 0x3, 2)
    assert not is_malformed(Command(OP_DELETE, 0, 48, good.prefix, fb_valid=1, fb_len=47), 0x3, 2)
    assert not is_malformed(Command(OP_DELETE, 0, 48, good.prefix, fb_valid=0, fb_len=60), 0x3, 2)
    assert malformed_reason(good, 0x3, 2, beats=1) == "frame of 1 beats"
    assert is_malformed(good, 0x3, 2, beats=3)
    reserved = Command(OP_ADD, 0, 48, good.prefix, reserved=(1 << 128) - 1)
    assert not is_malformed(Command.decode(*reserved.beats()), 0x3, 2)


# -----------------------------------------------------------------------------
# Pools and memory rules
# -----------------------------------------------------------------------------


def test_hold_pages():
    assert not any(hold_pages(0))
    assert hold_pages(1)[0] == 32 and hold_pages(5)[0] == 2 and hold_pages(6)[0] == 1
    assert sum(hold_pages(16)) == 1
    assert stage_of_len(17) == 2 and stage_of_len(24) == 2 and stage_of_len(25) == 3 and stage_of_len(128) == 15
    pages = hold_pages(64)
    assert pages[chunk_pool(7)] == 1 and pages[leaf_pool(7)] == 1 and pages[chunk_pool(8)] == 0
    assert sum(hold_pages(128)) == 29


def test_pool_sizes():
    assert pool_pages(0, 0) == 1024 and pool_pages(chunk_pool(7), 0) == 4096 and pool_pages(chunk_pool(8), 0) == 512
    assert pool_pages(0, 4) == 64 and pool_pages(chunk_pool(2), 4) == 16 and pool_pages(leaf_pool(7), 4) == 16
    assert max_pages(256, 16) == 16 and max_pages(300, 16) == 16 and max_pages(17, 16) == 1
    assert min_pages(1, 16) == 0 and min_pages(0, 16) == 0 and min_pages(16, 16) == 1
    assert min_pages(256, 16, pool=1) == 15 and min_pages(256, 64, pool=0) == 62 and min_pages(300, 64, pool=0) == 62


def test_quota_rule():
    state = PoolState.empty(2, 4)
    state.vrf_max[0] = 16
    stage7 = leaf_pool(7)
    assert state.decide(0, 64) == CODE_OK
    state.grant(0, 64)
    assert state.decide(0, 64) == CODE_FULL
    state.held[0] = [0] * NUM_POOLS
    state.owned[0][stage7] = 1
    state.free[stage7] -= 1
    assert state.decide(0, 64) == CODE_QUOTA
    assert state.decide(0, 48) == CODE_OK
    assert state.decide(1, 64) == CODE_OK
    assert state.decide(0, 0) == CODE_OK


def test_full_rule_and_minimum():
    state = PoolState.empty(2, 4)
    stage15 = leaf_pool(15)
    state.vrf_min[1] = 256
    assert state.decide(0, 128) == CODE_FULL
    state.vrf_min[1] = 128
    for _ in range(8):
        assert state.decide(0, 128) == CODE_OK
        state.grant(0, 128)
    assert state.held[0][stage15] == 8
    assert state.decide(0, 128) == CODE_FULL
    assert state.decide(1, 128) == CODE_OK


def test_state_at_rest():
    state = PoolState.empty(2, 4)
    assert state.free[0] == 63 and not state.problems()
    state.owned[1][0] = 2
    assert state.problems()
    state.free[0] -= 2
    assert not state.problems()


def test_idle_pools():
    for shift, pages in ((0, 1024), (4, 64)):
        idle = PoolState.empty(2, shift)
        assert idle.free[0] == pages - 1 and idle.free[chunk_pool(5)] == pool_pages(chunk_pool(5), shift)
        assert not any(map(any, idle.owned)) and not any(map(any, idle.held))
        assert not idle.differences(PoolState.empty(2, shift))

    # Two pages left owned after the last route went still add up
    leaked = PoolState.empty(2, 4)
    for pool in (chunk_pool(5), leaf_pool(5)):
        leaked.owned[0][pool] = 1
        leaked.free[pool] -= 1
    assert not leaked.problems()
    assert len(leaked.differences(PoolState.empty(2, 4))) == 4


def test_bounds():
    state = PoolState.empty(2, 4)
    bounds = PoolBounds(state)
    assert bounds.legal(0, 64, quiet=True) == {CODE_OK}
    assert bounds.legal(0, 64) == {CODE_OK}
    for _ in range(14):
        bounds.grant(0, 64)
    assert CODE_FULL not in bounds.legal(1, 64)
    bounds.grant(0, 64)
    assert CODE_FULL in bounds.legal(1, 64)
    state.vrf_max[1] = 0
    assert bounds.legal(1, 64) == {CODE_QUOTA}
    assert bounds.legal(1, 0) == {CODE_QUOTA} or not any(hold_pages(0))


def test_status_rules():
    rules = StatusRules(2, PoolBounds(PoolState.empty(2, 4)))
    add = route(OP_ADD, "2001:db8:1::/48", 3)
    assert rules.legal(add, 0x3) == {CODE_OK}
    assert rules.legal(add, 0x3, queued_ahead=4) == {CODE_OK, CODE_FULL}
    assert rules.legal(add, 0x1, beats=2) == {CODE_OK}
    assert rules.legal(route(OP_ADD, "2001:db8:1::/48", vrf=1), 0x1) == {CODE_MALFORMED}
    for index in range(245):
        rules.commit(index, Command(OP_DELETE, 0, 128, index))
    assert rules.legal(add, 0x3) == {CODE_OK}
    rules.commit(300, Command(OP_DELETE, 0, 128, 1000))
    assert CODE_FULL in rules.legal(add, 0x3)
    assert CODE_FULL not in rules.legal(route(OP_DELETE, "2001:db8:1::/48"), 0x3)
    rules.pools.state.vrf_max[1] = 0
    hosted = route(OP_ADD, "2001:db8:1::1/128", 4, vrf=1)
    assert rules.legal(hosted, 0x3) == {CODE_QUOTA}
    rules.delta.commit(302, hosted)
    assert CODE_OK in rules.legal(hosted, 0x3)
    rules.delta.seen_empty(303)
    assert rules.legal(route(OP_DELETE, "2001:db8:1::/48"), 0x3) == {CODE_OK}


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------


def test_register_map():
    register_map = RegisterMap(2, 4)
    assert register_map[reg.ID].reset == 0x43484E36
    assert register_map[reg.BUILD].reset == 0x00020004
    assert register_map[reg.POOL_PAGES].reset == 64
    assert not register_map.mapped(reg.vrf_max(2))
    assert register_map.illegal(reg.MERGE_SHARE, 1) and not register_map.illegal(reg.MERGE_SHARE, 2)
    assert register_map.illegal(reg.port_weight(3), 0x100)
    assert register_map.illegal(reg.POOL_SELECT, 29) and register_map.illegal(reg.POOL_SELECT, reg.pool_select(0, 2))
    assert not register_map.illegal(reg.POOL_SELECT, reg.pool_select(28, 1))
    assert register_map[reg.POOL_FREE].reset == 63
    assert all(not register_map.mapped(address) for address in register_map.unmapped_samples())
    registers = Registers(register_map)
    registers.write(10, reg.VRF_ENABLE, 0x1, 0xF)
    assert registers.enabled(1, 10) and not registers.enabled(1, 11)
    registers.write(12, reg.vrf_max(1), 300, 0x3)
    assert registers.fractions()[1] == [256, 300]
    assert NUM_POOLS == 29
