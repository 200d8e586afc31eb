# =============================================================================
# chn_cover_cases.py : directed cases for LPM cover points
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from chn_cases import DECIDED, OK_ONLY, all_ports, load
from chn_env import Env, add, delete
from chn_model import CODE_FULL, CODE_MALFORMED, Command
from chn_model import registers as reg
from chn_routes import SEEDS

STALL_COMMANDS = 12
FILL_DELETES   = 252
SLOW_SHARE     = 31


def light_source(env, generator, addresses):
    def source():
        vrf = generator.choice((0, 1))
        address = generator.choice(addresses)
        if not env.rpf:
            return (vrf, address)
        return (vrf, address, generator.choice(addresses), 0)

    return source


async def command_stall(dut):
    """Statuses held until cmd_tready falls, then a reset while one is held."""
    env = Env(dut, SEEDS["corners"] + 11)
    await env.start()
    generator = random.Random(SEEDS["corners"] + 11)
    await load(env, {(0, 16, 0x0C000000): 300, (1, 16, 0x0C000000): 301})
    all_ports(env, light_source(env, generator, [0x0C000001, 0x0C00FF00, 0x0D000000]), valid_rate=0.3)

    # Fill the VRF queue and the immediate answers
    env.sts.pause = True
    records = []
    for index in range(STALL_COMMANDS):
        command = add(0, 28, 0x0C010000 | index << 4, 310 + index)
        records.append(await env.send(command, expect=DECIDED, wait=False))
    records.append(await env.send(Command(opcode=0, vrf=0, length=8, prefix=0x0C000000, nh=1),
                                  expect=(CODE_MALFORMED,), fallback=False, wait=False))
    await env.cycles(200)
    waiting = sum(1 for record in records if record.transfer < 0)
    if waiting == 0:
        env.error("every command transferred while the statuses were held")
    env.sts.pause = False
    await env.drain_commands()

    # Reset while a decided status is held
    env.sts.pause = True
    for index in range(3):
        await env.send(add(1, 28, 0x0C020000 | index << 4, 330 + index), expect=DECIDED, wait=False)
    await env.cycles(100)
    await env.reset(cycles=3)
    env.sts.pause = False
    await env.send(add(0, 24, 0x0C030000, 340), expect=OK_ONLY)
    await env.cycles(100)
    await env.drain_lookups()
    env.check()


async def apb_around_reset(dut):
    """A register read started in reset completes in the first cycle after it."""
    env = Env(dut, SEEDS["reset"] + 11)
    await env.start()
    await env.send(add(0, 16, 0x0C000000, 350), expect=OK_ONLY)

    for cycles in (4, 7):
        reset = cocotb.start_soon(env.reset(cycles=cycles, wait_ready=False))
        await RisingEdge(dut.clk)
        value = await env.apb.read(reg.ID)
        if value != reg.ID_VALUE:
            env.error(f"ID read across reset returned 0x{value:x}")
        await reset
        await env.wait_ready()
        seen = await env.read(reg.VRF_ENABLE)
        if seen != env.map[reg.VRF_ENABLE].reset:
            env.error(f"VRF_ENABLE reads 0x{seen:x} after reset")
        await env.send(add(0, 16, 0x0C000000, 351 + cycles), expect=OK_ONLY)
    await env.cycles(100)
    env.check()


async def delta_full(dut):
    """Long deletes wait behind a long delete in group steps until the delta buffer is full."""
    env = Env(dut, SEEDS["corners"] + 13)
    await env.start()
    generator = random.Random(SEEDS["corners"] + 13)
    await load(env, {(0, 16, 0x0C000000): 370})
    all_ports(env, light_source(env, generator, [0x0C000001, 0x0C00FF00, 0x90000000]))
    await env.write(reg.MERGE_SHARE, SLOW_SHARE)

    # A second entry of length 1 to 9 waits until the first retires, and
    # deletes hold no pages. The delta entries therefore run out first. The
    # deletes are paced to keep the VRF queue from refusing them instead.
    await env.send(delete(0, 1, 0x00000000), expect=OK_ONLY)
    await env.cycles(50)
    records = []
    for index in range(FILL_DELETES):
        while len(env.outstanding) >= 3:
            await env.cycles(1)
        prefix = (0x100 + index) << 23
        records.append(await env.send(delete(0, 9, prefix), expect=DECIDED, wait=False))
    await env.drain_commands()
    refused = sum(1 for record in records if record.status.code == CODE_FULL)
    if refused == 0:
        env.error(f"no delete of {FILL_DELETES} was refused full")

    # A reset empties the buffer far sooner than the merges would
    await env.reset(cycles=3)
    await env.send(add(0, 24, 0x90000000, 371), expect=OK_ONLY)
    await env.cycles(100)
    await env.drain_lookups()
    env.check()
