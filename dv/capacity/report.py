#!/usr/bin/env python3
# =============================================================================
# report.py : capacity run check and pool fill report
# =============================================================================

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

POOLS = ("LF1", "C2", "LF2", "C3", "LF3")
POOL_WORDS = (16384, 16384, 32768, 16384, 16384)
NUM_VRF = 16
STATUS_NAMES = {0: "ok", 1: "quota", 2: "full", 3: "malformed"}
LISTED_MISMATCHES = 20

# Sustained update figures of the performance targets
UPDATE_PERIOD = 4000
UPDATE_LIMIT = 16000
LENGTH_CLASSES = ((0, 0), (1, 9), (10, 15), (16, 24), (25, 32))
TARGET_CLASS = (16, 24)

# Bound of the interface specification, section 9: one whole step of the long
# entry, the short entry in merge at the commit and those taken after it, and
# the entry's own merge
STEP_BOUND = 1300
MERGE_BOUND = 1756
RESERVE_RETURN = 2700
OPCODES = {1: "add", 2: "modify", 3: "delete"}


def mask(length):
    return ((1 << length) - 1) << (32 - length) if length else 0


def class_name(shortest, longest):
    return f"len{shortest}" if shortest == longest else f"len{shortest}_{longest}"


def length_class(length):
    return next(bounds for bounds in LENGTH_CLASSES if bounds[0] <= length <= bounds[1])


def decode(line):
    word = int(line, 16)
    return {
        "vrf": word >> 4 & 0xF,
        "len": word >> 8 & 0x3F,
        "seq": word >> 16 & 0xFFFF,
        "prefix": word >> 32 & 0xFFFFFFFF,
        "nh": word >> 64 & 0x3FFF,
    }


class Results:
    def __init__(self, path):
        self.problems = []
        self.start = None
        self.cycles = {}
        self.refused = {}
        self.retried = Counter()
        self.retries = None
        self.statuses = None
        self.pools = {}
        self.usage = {}
        self.counters = {}
        self.growth = {}
        self.lookups = []
        self.watchdog = None
        self.stopped = None
        self.ended = False
        self.churn_start = None
        self.churn_skipped = False
        self.churn_statuses = []
        self.churn_retired = {}
        self.churn_unretired = []
        self.churn_ports = {}
        self.churn_pools = {}
        self.churn_summary = None
        self.burst_start = None
        self.burst_skipped = False
        self.burst_statuses = []
        self.burst_retired = {}
        self.burst_unretired = []
        self.burst_summary = None
        if not path.is_file():
            self.problems.append(f"no results file {path}")
            return
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            try:
                self.parse(fields)
            except (ValueError, IndexError, KeyError):
                self.problems.append(f"unparsed results line {number}: {line[:80]}")

    def parse(self, fields):
        kind = fields[0]
        values = fields[1:]
        if kind == "start":
            self.start = tuple(int(value) for value in values[:3])
        elif kind == "cycles":
            self.cycles[values[0]] = int(values[1])
        elif kind == "statuses":
            self.statuses = tuple(int(value) for value in values[:4])
        elif kind == "refused":
            self.refused[int(values[0])] = int(values[1])
        elif kind == "retried":
            self.retried[int(values[0])] += 1
        elif kind == "retries":
            self.retries = int(values[0])
        elif kind == "pool":
            self.pools[int(values[0])] = tuple(int(value) for value in values[1:4])
        elif kind == "usage":
            self.usage[(int(values[0]), int(values[1]))] = (int(values[2]), int(values[3]))
        elif kind == "counter":
            self.counters[values[0]] = int(values[1])
        elif kind == "growth":
            self.growth.setdefault(int(values[0]), {})[int(values[1])] = (int(values[2]), int(values[3]))
        elif kind == "lookup":
            index, vrf, address, hit, nh, length = values
            self.lookups.append((int(index), int(vrf), int(address, 16), int(hit), int(nh), int(length)))
        elif kind == "watchdog":
            self.watchdog = (int(values[0]), int(values[1]))
        elif kind == "stopped":
            self.stopped = int(values[0])
        elif kind == "end":
            self.ended = True
        elif kind == "churn_start":
            self.churn_start = tuple(int(value) for value in values[:4])
        elif kind == "churn_skipped":
            self.churn_skipped = True
        elif kind == "churn_status":
            self.churn_statuses.append(tuple(int(value) for value in values[:5]))
        elif kind == "churn_retire":
            command, length, commit, took = (int(value) for value in values[:4])
            if command in self.churn_retired:
                raise ValueError("retired twice")
            self.churn_retired[command] = (length, commit, took)
        elif kind == "churn_unretired":
            self.churn_unretired.append(int(values[0]))
        elif kind == "churn_port":
            self.churn_ports[int(values[0])] = (int(values[1]), int(values[2]))
        elif kind == "churn_pool":
            self.churn_pools[int(values[0])] = (int(values[1]), int(values[2]))
        elif kind == "sustained-summary":
            self.churn_summary = dict(field.split("=", 1) for field in values)
        elif kind == "burst_start":
            self.burst_start = tuple(int(value) for value in values[:4])
        elif kind == "burst_skipped":
            self.burst_skipped = True
        elif kind == "burst_status":
            self.burst_statuses.append(tuple(int(value) for value in values[:5]))
        elif kind == "burst_retire":
            command, length, commit, took = (int(value) for value in values[:4])
            if command in self.burst_retired:
                raise ValueError("retired twice")
            self.burst_retired[command] = (length, commit, took)
        elif kind == "burst_unretired":
            self.burst_unretired.append(int(values[0]))
        elif kind == "burst-summary":
            self.burst_summary = dict(field.split("=", 1) for field in values)
        else:
            raise ValueError(kind)


# -----------------------------------------------------------------------------
# Reference LPM over the committed routes
# -----------------------------------------------------------------------------


def build_tables(routes, count, refused):
    tables = [dict() for _ in range(NUM_VRF)]
    for index in range(count):
        if index in refused:
            continue
        route = routes[index]
        tables[route["vrf"]][(route["prefix"], route["len"])] = route["nh"]
    return tables


def longest_match(table, address):
    for length in range(32, -1, -1):
        key = (address & mask(length), length)
        if key in table:
            return 1, table[key], length
    return 0, 0, 0


# -----------------------------------------------------------------------------
# Report text
# -----------------------------------------------------------------------------


def table_text(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).rjust(width) for cell, width in zip(header, widths)), rule]
    lines += ["  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)) for row in rows]
    lines.append(rule)
    return lines


def section(lines, title):
    lines += ["", title, "-" * len(title), ""]


def churn_section(lines, results, churn, failures):
    """Sustained churn figures, checked against the update targets."""
    if not churn:
        lines.append("The run sent no churn after the load.")
        return None
    if results.churn_skipped:
        failures.append("the churn was skipped, because the delta buffer did not drain after the load")
        lines.append("The churn was not run, because the delta buffer did not drain after the load.")
        return None
    if results.churn_start is None:
        failures.append("the churn did not start")
        lines.append("The churn did not start.")
        return None
    count, period, limit, _ = results.churn_start
    if (count, period, limit) != (churn, UPDATE_PERIOD, UPDATE_LIMIT):
        failures.append(
            f"the churn ran {count} commands, one every {period} cycles, with a limit of {limit} cycles, "
            f"not {churn}, {UPDATE_PERIOD} and {UPDATE_LIMIT}"
        )

    # Outcomes from the status and retirement lines
    codes = Counter(code for _, _, _, _, code in results.churn_statuses)
    refused = [status for status in results.churn_statuses if status[4] != 0]
    ok = codes.get(0, 0)
    worst = {}
    retired = Counter()
    over = []
    for command, (length, commit, took) in results.churn_retired.items():
        bounds = length_class(length)
        retired[bounds] += 1
        worst[bounds] = max(worst.get(bounds, 0), took)
        if bounds == TARGET_CLASS and took > UPDATE_LIMIT:
            over.append((command, length, commit, took))
    if len(results.churn_statuses) < churn:
        failures.append(f"{len(results.churn_statuses)} of {churn} churn statuses came back")
    if refused:
        failures.append(f"{len(refused)} of {len(results.churn_statuses)} churn commands refused")
    if over:
        failures.append(f"{len(over)} /16 to /24 churn entries retired more than {UPDATE_LIMIT} cycles after commit")
    if results.churn_unretired:
        failures.append(f"{len(results.churn_unretired)} churn entries never retired")
    if len(results.churn_retired) != ok:
        failures.append(f"{ok} churn commands were ok and {len(results.churn_retired)} retired")

    # The bench's own line must agree with the lines it wrote
    summary = results.churn_summary
    expected = {
        "commands": str(len(results.churn_statuses)),
        "ok": str(len(results.churn_retired)),
        "full": str(codes.get(2, 0)),
        "quota": str(codes.get(1, 0)),
        "errors": "0",
    }
    for bounds in LENGTH_CLASSES:
        expected[f"worst_{class_name(*bounds)}"] = str(worst[bounds]) if bounds in worst else "none"
    if summary is None:
        failures.append("the testbench printed no sustained-summary line")
        summary = {}
    else:
        for name, value in expected.items():
            if summary.get(name) != value:
                failures.append(f"sustained-summary {name}={summary.get(name)}, the results give {value}")

    lookups = sum(returned for returned, _ in results.churn_ports.values())
    cycles = results.cycles.get("churn")
    rows = [
        ("commands sent", len(results.churn_statuses)),
        ("commands in the plan", churn),
        ("period, cycles", period),
        ("statuses ok", ok),
        ("statuses quota", codes.get(1, 0)),
        ("statuses full", codes.get(2, 0)),
        ("statuses malformed", codes.get(3, 0)),
        ("refused commands sent again", summary.get("retried", "-")),
        ("peak delta occupancy", summary.get("peak_occupancy", "-")),
        ("cycles of the churn", cycles if cycles is not None else "-"),
        ("lookup results during the churn", lookups),
        ("lookups per cycle", f"{lookups / cycles:.3f}" if cycles else "-"),
        ("entries never retired", len(results.churn_unretired)),
    ]
    lines.append(
        f"After the drain, {churn} commands of the enterprise churn mix went to the loaded table, one every "
        f"{period} cycles, while every lookup port offered a request in every cycle. Each command is timed from "
        "its status transfer to the retirement of its delta entry, as the testbench saw it on the delta buffer, "
        "and a refused command was sent again in the next period in place of a new one."
    )
    lines.append("")
    lines += table_text(("Item", "Value"), rows)
    lines.append("")
    lines.append(
        f"The table below lists the retire time by length class. The target applies to /16 to /24 entries "
        f"({UPDATE_LIMIT} cycles at most)."
    )
    lines.append("")
    rows = []
    for bounds in LENGTH_CLASSES:
        name = f"/{bounds[0]}" if bounds[0] == bounds[1] else f"/{bounds[0]} to /{bounds[1]}"
        target = UPDATE_LIMIT if bounds == TARGET_CLASS else "-"
        if bounds not in worst:
            verdict = "-"
        elif bounds == TARGET_CLASS:
            verdict = "met" if worst[bounds] <= UPDATE_LIMIT else "missed"
        else:
            verdict = "-"
        rows.append((name, retired.get(bounds, 0), worst.get(bounds, "none"), target, verdict))
    lines += table_text(("Length", "Retired", "Worst retire", "Target", "Verdict"), rows)
    if refused:
        lines += ["", "Refused churn commands:", ""]
        rows = [
            (slot, command, OPCODES.get(opcode, opcode), f"/{length}", STATUS_NAMES.get(code, code))
            for slot, command, opcode, length, code in refused[:LISTED_MISMATCHES]
        ]
        lines += table_text(("Seq", "Command", "Kind", "Length", "Status"), rows)
    if over:
        lines += ["", f"/16 to /24 entries over {UPDATE_LIMIT} cycles:", ""]
        rows = [(command, f"/{length}", commit, took) for command, length, commit, took in over[:LISTED_MISMATCHES]]
        lines += table_text(("Command", "Length", "Commit cycle", "Retire cycles"), rows)
    if results.churn_pools:
        lines += ["", "The table below lists the words in use of each pool after the load and after the churn.", ""]
        rows = []
        for pool, name in enumerate(POOLS):
            before = results.pools.get(pool)
            after = results.churn_pools.get(pool)
            rows.append(
                (
                    name,
                    POOL_WORDS[pool] - before[1] if before else "-",
                    POOL_WORDS[pool] - after[1] if after else "-",
                )
            )
        lines += table_text(("Pool", "After the load", "After the churn"), rows)
    return " ".join(f"{name}={value}" for name, value in summary.items()) if summary else None


def burst_section(lines, results, burst, failures):
    """Retire times of short entries of 15 VRFs committed while a /1 is merged."""
    if not burst:
        lines.append("The run sent no burst.")
        return None
    if results.burst_skipped:
        failures.append("the burst was skipped, because the delta buffer did not drain after the load")
        lines.append("The burst was not run, because the delta buffer did not drain after the load.")
        return None
    if results.burst_start is None:
        failures.append("the burst did not start")
        lines.append("The burst did not start.")
        return None
    count, wait, bound, _ = results.burst_start
    others = burst - 2
    expected_bound = STEP_BOUND + others * MERGE_BOUND + MERGE_BOUND
    if (count, bound) != (burst, expected_bound):
        failures.append(f"the burst ran {count} commands against a bound of {bound}, not {burst} and {expected_bound}")

    refused = [status for status in results.burst_statuses if status[4] != 0]
    short = {
        command: entry for command, entry in results.burst_retired.items() if length_class(entry[0]) == TARGET_CLASS
    }
    worst = max((took for _, _, took in short.values()), default=None)
    long_entry = results.burst_retired.get(0)
    if len(results.burst_statuses) != burst:
        failures.append(f"{len(results.burst_statuses)} of {burst} burst statuses came back")
    if refused:
        failures.append(f"{len(refused)} of {len(results.burst_statuses)} burst commands refused")
    if results.burst_unretired or len(results.burst_retired) != burst:
        failures.append(f"{len(results.burst_retired)} of {burst} burst entries retired")
    if worst is None:
        failures.append("no /16 to /24 burst entry retired")
    elif worst > bound:
        failures.append(f"a /16 to /24 burst entry retired {worst} cycles after its commit, over the bound of {bound}")

    summary = results.burst_summary
    if summary is None:
        failures.append("the testbench printed no burst-summary line")
        summary = {}
    elif summary.get(f"worst_{class_name(*TARGET_CLASS)}") != (str(worst) if worst is not None else "none"):
        failures.append(f"burst-summary gives worst {summary.get(f'worst_{class_name(*TARGET_CLASS)}')}, "
                        f"the results give {worst}")

    lines.append(
        f"After the churn a /1 of VRF 0 was committed and, {wait} cycles later while it was merged in group "
        f"steps, a /17 in each of the other {burst - 1} VRFs, one after the other, with every lookup port "
        "offering a request in every cycle. The bound is that of the interface specification, section 9, for "
        f"one of {burst - 1} short entries: a whole step, the entry in merge at its commit and those taken after "
        f"it, at most the {others} others, and its own merge, {STEP_BOUND} + {others} x {MERGE_BOUND} + "
        f"{MERGE_BOUND} = {expected_bound} cycles, and {RESERVE_RETURN} more for every term that borrows a "
        "reserve page. The "
        f"specification's {UPDATE_LIMIT}-cycle figure applies at the sustained rate (section 3)."
    )
    lines.append("")
    rows = [
        ("commands", len(results.burst_statuses)),
        ("statuses ok", sum(1 for status in results.burst_statuses if status[4] == 0)),
        ("/16 to /24 entries retired", len(short)),
        ("worst /16 to /24 retire, cycles", worst if worst is not None else "-"),
        ("bound, cycles", bound),
        ("verdict", "-" if worst is None else "within" if worst <= bound else "over"),
        ("/1 retire, cycles", long_entry[2] if long_entry else "-"),
        ("cycles of the burst", results.cycles.get("burst", "-")),
    ]
    lines += table_text(("Item", "Value"), rows)
    if short:
        lines += ["", "The table below lists each short entry in the order of its commit.", ""]
        rows = [(command, f"/{length}", commit, took) for command, (length, commit, took) in
                sorted(short.items(), key=lambda item: item[1][1])]
        lines += table_text(("Command", "Length", "Commit cycle", "Retire cycles"), rows)
    return " ".join(f"{name}={value}" for name, value in summary.items()) if summary else None


def main():
    parser = argparse.ArgumentParser(description="Capacity run check and pool fill report")
    parser.add_argument("--routes", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--log", required=True, type=Path)
    parser.add_argument("--rc", required=True, type=Path)
    parser.add_argument("--seconds", required=True, type=Path)
    parser.add_argument("--mix", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--checkers", type=int, choices=(0, 1), default=1)
    parser.add_argument("--churn", type=int, default=0, help="churn commands the run was to send after the load")
    parser.add_argument("--burst", type=int, default=0, help="burst commands the run was to send after the churn")
    parser.add_argument(
        "--assertion-pattern",
        required=True,
        help="regular expression of a log line of a failed assertion, with its message as group 1",
    )
    arguments = parser.parse_args()

    failures = []
    routes = [decode(line) for line in arguments.routes.read_text().split()]
    results = Results(arguments.results)
    failures += results.problems

    rc_text = arguments.rc.read_text().strip() if arguments.rc.is_file() else ""
    rc = int(rc_text) if rc_text.isdigit() else None
    seconds_text = arguments.seconds.read_text().strip() if arguments.seconds.is_file() else ""
    log = arguments.log.read_text(errors="replace") if arguments.log.is_file() else ""
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", log, re.MULTILINE)
    assertion_failures = Counter(
        match.group(1).strip() for match in re.finditer(arguments.assertion_pattern, log, re.MULTILINE)
    )

    if rc is None:
        failures.append("the simulator left no exit code")
    elif rc == 124:
        failures.append("the simulation timed out")
    elif rc != 0:
        failures.append(f"the simulator exited with code {rc}")
    if not summary:
        failures.append("the testbench printed no pass and fail line")
    elif summary[-1][1] != "0":
        failures.append(f"the testbench counted {summary[-1][1]} failures")
    if results.watchdog:
        failures.append(f"the watchdog stopped the run at cycle {results.watchdog[0]}")
    if results.stopped:
        failures.append(f"the run stopped at its error limit ({results.stopped})")
    if results.start is None or not results.ended:
        failures.append("the results file is incomplete")

    count, lookup_count, occupancy = results.start or (0, 0, 0)
    if results.statuses is None:
        failures.append("the load did not finish")
    statuses = results.statuses or ("-",) * 4
    if results.refused:
        failures.append(f"{len(results.refused)} of {count} commands refused")
    if results.retries is None or results.retries != sum(results.retried.values()):
        failures.append(f"the run counted {results.retries} retries and listed {sum(results.retried.values())}")

    # Pool fill
    lines = ["Capacity run report", "===================", ""]
    lines.append(
        f"The run loaded {count} routes of the enterprise mix into the full lpm4 build through the command "
        f"stream, with at most {occupancy} delta entries and commands in flight, and read the pool registers "
        "once the delta buffer had drained. A command answered full while other holds were pending was sent "
        "again once the delta buffer had drained to half that number."
    )
    if arguments.churn:
        lines[-1] += (
            " After the lookup sample the run sent sustained updates at full lookup load, as described in section 3."
        )
    if arguments.burst:
        lines[-1] += " A burst of short entries beside a long one followed, as described in section 4."

    section(lines, "1. Run")
    rows = [
        ("routes sent", count),
        ("statuses ok", statuses[0]),
        ("statuses quota", statuses[1]),
        ("statuses full", statuses[2]),
        ("statuses malformed", statuses[3]),
        ("commands refused full and sent again", len(results.retried)),
        ("full answers followed by a retry", sum(results.retried.values())),
        ("cycles to initialize", results.cycles.get("init", "-")),
        ("cycles to load", results.cycles.get("load", "-")),
        ("cycles to drain", results.cycles.get("drain", "-")),
        ("cycles in all", results.cycles.get("total", "-")),
        ("wall time, s", seconds_text or "-"),
        ("simulator exit code", rc if rc is not None else "-"),
    ]
    for name in ("STS_OK", "STS_QUOTA", "STS_FULL", "STS_MALFORMED", "MERGES", "DELTA_PEAK"):
        rows.append((name, results.counters.get(name, "-")))
    lines.append("The table lists the command outcomes, the run length and the counters read at the end.")
    lines.append("")
    lines += table_text(("Item", "Value"), rows)

    section(lines, "2. Pool fill")
    if len(results.pools) != len(POOLS):
        failures.append("the pool registers were not read")
    rows = []
    for pool, name in enumerate(POOLS):
        live, free, charged = results.pools.get(pool, (None, None, None))
        used_sum = sum(results.usage.get((vrf, pool), (0, 0))[0] for vrf in range(NUM_VRF))
        charged_sum = sum(results.usage.get((vrf, pool), (0, 0))[1] for vrf in range(NUM_VRF))
        if live is None:
            rows.append((name, POOL_WORDS[pool], "-", "-", "-", "-", used_sum, charged_sum))
            continue
        in_use = POOL_WORDS[pool] - free
        rows.append(
            (
                name,
                POOL_WORDS[pool],
                live,
                free,
                charged,
                f"{100.0 * in_use / POOL_WORDS[pool]:.1f}",
                used_sum,
                charged_sum,
            )
        )
        # The first LF1 page holds the shared empty segment and belongs to no VRF
        root_words = 16 if name == "LF1" else 0
        if used_sum + free + root_words != POOL_WORDS[pool]:
            failures.append(
                f"{name}: the VRFs own {used_sum} words and {free} are free, which does not make {POOL_WORDS[pool]}"
            )
        if live > used_sum:
            failures.append(f"POOL_LIVE of {name} reads {live}, above the {used_sum} words the VRFs own")
        if charged or charged_sum:
            failures.append(f"{name} still holds charges after the delta buffer drained")
    lines.append(
        "The table lists each pool after the load. Size less POOL_FREE gives the fill in percent, and the last "
        "two columns add up POOL_USAGE over the VRFs."
    )
    lines.append("")
    lines += table_text(
        ("Pool", "Words", "POOL_LIVE", "POOL_FREE", "POOL_CHARGED", "Fill %", "VRF used", "VRF charged"), rows
    )

    section(lines, "3. Sustained churn")
    churn_line = churn_section(lines, results, arguments.churn, failures)

    section(lines, "4. Short entries beside a long one")
    burst_line = burst_section(lines, results, arguments.burst, failures)

    section(lines, "5. Usage by VRF")
    if len(results.usage) != NUM_VRF * len(POOLS):
        failures.append("the POOL_USAGE registers were not all read")
    per_vrf = Counter(route["vrf"] for index, route in enumerate(routes[:count]) if index not in results.refused)
    rows = []
    for vrf in range(NUM_VRF):
        row = [vrf, per_vrf.get(vrf, 0)]
        row += [results.usage.get((vrf, pool), ("-", "-"))[0] for pool in range(len(POOLS))]
        rows.append(tuple(row))
    lines.append("The table lists the routes and the words in use (POOL_USAGE[15:0]) of each VRF.")
    lines.append("")
    lines += table_text(("VRF", "Routes") + POOLS, rows)

    section(lines, "6. Growth")
    if results.growth:
        rows = []
        for answered in sorted(results.growth):
            row = [answered]
            for pool in range(len(POOLS)):
                live, free = results.growth[answered].get(pool, (None, None))
                row.append("-" if free is None else f"{POOL_WORDS[pool] - free} ({live})")
            rows.append(tuple(row))
        lines.append(
            "The table lists the words in use of each pool (size less POOL_FREE, with POOL_LIVE in parentheses) "
            "as the statuses came back, while merges were still pending."
        )
        lines.append("")
        lines += table_text(("Statuses",) + POOLS, rows)
    else:
        lines.append("No growth samples were taken.")

    section(lines, "7. Lookup sample")
    tables = build_tables(routes, count, results.refused)
    mismatches = []
    for index, vrf, address, hit, nh, length in results.lookups:
        expected = longest_match(tables[vrf], address)
        if (hit, nh if hit else 0, length if hit else 0) != expected or (not hit and (nh or length)):
            mismatches.append((index, vrf, address, expected, (hit, nh, length)))
    seen = {lookup[0] for lookup in results.lookups}
    if len(seen) != lookup_count:
        failures.append(f"{len(seen)} of {lookup_count} lookup results came back")
    if mismatches:
        failures.append(f"{len(mismatches)} of {len(results.lookups)} lookups differ from the reference LPM")
    hits = sum(1 for lookup in results.lookups if lookup[3])
    lines.append(
        f"{len(results.lookups)} lookups were checked against a longest-prefix match over the committed routes, "
        f"{hits} of them hits, and {len(mismatches)} differed."
    )
    if mismatches:
        lines.append("")
        rows = [
            (index, vrf, f"{address >> 24}.{address >> 16 & 255}.{address >> 8 & 255}.{address & 255}")
            + tuple(f"{h}/{n}/{l}" for h, n, l in (expected, seen_result))
            for index, vrf, address, expected, seen_result in mismatches[:LISTED_MISMATCHES]
        ]
        lines += table_text(("Lookup", "VRF", "Address", "Expected hit/nh/len", "Seen hit/nh/len"), rows)

    section(lines, "8. Refused commands")
    if results.refused:
        rows = []
        for index in sorted(results.refused)[:LISTED_MISMATCHES]:
            route = routes[index]
            prefix = route["prefix"]
            rows.append(
                (
                    index,
                    route["vrf"],
                    f"{prefix >> 24}.{prefix >> 16 & 255}.{prefix >> 8 & 255}.{prefix & 255}/{route['len']}",
                    STATUS_NAMES.get(results.refused[index], results.refused[index]),
                )
            )
        lines.append(f"{len(results.refused)} commands were refused. The first are listed below.")
        lines.append("")
        lines += table_text(("Seq", "VRF", "Prefix", "Status"), rows)
    else:
        lines.append("No command was refused.")

    section(lines, "9. Assertion failures")
    if not arguments.checkers:
        lines.append("The bound checkers were not compiled into this run.")
    elif assertion_failures:
        failures.append(f"{sum(assertion_failures.values())} assertion failures")
        lines.append("The bound checkers reported the failures below, counted by message.")
        lines.append("")
        lines += table_text(
            ("Count", "Checker message"), [(number, text) for text, number in assertion_failures.most_common()]
        )
    else:
        lines.append("No assertion failed.")

    section(lines, "10. Verdict")
    fits = results.ended and statuses[0] == count == len(routes) and not results.refused
    if fits:
        lines.append(f"All {count} routes of the mix fit the default pools and every status was ok.")
    else:
        lines.append(f"The run does not show that all {len(routes)} routes of the mix fit the default pools.")
    if churn_line:
        lines += ["", f"Sustained churn: {churn_line}"]
    if burst_line:
        lines += ["", f"Burst beside a /1: {burst_line}"]
    if failures:
        lines += ["", "The run failed these checks:", ""]
        lines += [f"* {failure}" for failure in failures]
    else:
        lines += ["", "Every other check passed."]

    lines += ["", "Mix", "---", "", arguments.mix.read_text() if arguments.mix.is_file() else "no mix summary"]
    arguments.out.write_text("\n".join(lines) + "\n")
    print(f"capacity: report in {arguments.out}")
    if churn_line:
        print(f"capacity: sustained-summary {churn_line}")
    if burst_line:
        print(f"capacity: burst-summary {burst_line}")
    for failure in failures:
        print(f"capacity: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
