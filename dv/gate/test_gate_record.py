# =============================================================================
# test_gate_record.py : stimulus and model results for the netlist replay
# =============================================================================

import os
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

import chn_env

# The build under test picks the case module; both share the scoreboard's expect
if os.environ.get("CHN_BUILD") == "lpm6":
    import chn_lpm6_cases as cases

    TIMEOUT_US = 1500
else:
    import chn_cases as cases

    TIMEOUT_US = 400

# Input ports in the order of the replay testbench's stimulus word
INPUTS = (
    "rst_n",
    "lookup_req_valid",
    "lookup_req_vrf",
    "lookup_req_addr",
    "lookup_req_tag",
    "lookup_credit_return",
    "cmd_tvalid",
    "cmd_tdata",
    "cmd_tlast",
    "sts_tready",
    "apb_psel",
    "apb_penable",
    "apb_pwrite",
    "apb_paddr",
    "apb_pwdata",
    "apb_pstrb",
    "apb_pprot",
)


async def record_inputs(dut, lines):
    """One line a cycle, sampled at the falling edge ahead of the rising edge that takes it."""
    handles = [getattr(dut, name) for name in INPUTS]
    while True:
        await FallingEdge(dut.clk)
        lines.append("".join(str(handle.value) for handle in handles).lower())


# Same body as test_small_table of the build's top-level suite. The model's
# prediction for every result is written as the scoreboard asks for it, one
# line a result: port, tag, hit, next hop and length.
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_small_table(dut):
    folder = Path(os.environ["CHN_REPLAY_DIR"])
    folder.mkdir(parents=True, exist_ok=True)
    model_expect = chn_env.Env.expect
    with open(folder / "expected.txt", "w") as expected:

        def expect(env, lookup, accept):
            result = model_expect(env, lookup, accept)
            expected.write(f"{lookup.port} {lookup.tag:02x} {int(result[0])} {result[1]:04x} {result[2]:02x}\n")
            return result

        chn_env.Env.expect = expect
        lines = []
        recorder = cocotb.start_soon(record_inputs(dut, lines))
        try:
            await cases.small_table_full_rate(dut)
        finally:
            recorder.cancel()
            chn_env.Env.expect = model_expect
    (folder / "stimulus.txt").write_text("\n".join(lines) + "\n")
