#!/usr/bin/env python3
# =============================================================================
# lpm6_report.py : IPv6 capacity run check and pool fill
# =============================================================================

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from lpm6_gen import Reference  # noqa: E402
from report import section, table_text  # noqa: E402

NUM_POOLS = 29
NUM_VRF = 16
NUM_PORTS = 4
STATUS_NAMES = ("ok", "quota", "full", "malformed")
LISTED = 20

# A pool must keep this share of its pages free after the load
FREE_SHARE = 0.25

# Update figures: lengths 33 to 128 retire within UPDATE_LIMIT cycles, and
# lookups keep LOOKUP_SHARE of the slots while merges are pending
UPDATE_LIMIT = 16000
UPDATE_LENGTHS = (33, 128)
LOOKUP_SHARE = 7 / 8
LENGTH_GROUPS = ((0, 0), (1, 32), (33, 64), (65, 127), (128, 128))

# Update-time formula of the interface specification at MERGE_SHARE 8: one
# step, a merge for each short entry ahead and the entry's own, and the return
# of a reserve page when the step borrows one
STEP_CYCLES = 1300
SHORT_MERGE_CYCLES = 3550
STEP_RETURN_CYCLES = 490
BURST_SHORT = 16
OPCODES = {1: "add", 2: "modify", 3: "delete"}


def pool_name(pool):
    if pool == 0:
        return "LF1"
    stage = (pool + 3) // 2
    return f"C{stage}" if pool % 2 else f"LF{stage}"


def decode(line):
    word = int(line, 16)
    return {
        "vrf": word >> 4 & 0xF,
        "len": word >> 8 & 0xFF,
        "seq": word >> 16 & 0xFFFF,
        "nh": word >> 32 & 0x3FFF,
        "prefix": word >> 128,
    }


class Phase:
    """Statuses, retirements and lookup ports of the churn or the burst."""

    def __init__(self):
        self.start = None
        self.skipped = False
        self.statuses = []
        self.retired = {}
        self.unretired = []
        self.ports = {}
        self.end = None

    def parse(self, kind, values):
        if kind == "start":
            self.start = tuple(int(value) for value in values[:3])
        elif kind == "skipped":
            self.skipped = True
        elif kind == "status":
            self.statuses.append(tuple(int(value) for value in values[:5]))
        elif kind == "retire":
            command, length, took = (int(value) for value in values[:3])
            if command in self.retired:
                raise ValueError("retired twice")
            self.retired[command] = (length, took)
        elif kind == "unretired":
            self.unretired.append((int(values[0]), int(values[1])))
        elif kind == "port":
            self.ports[int(values[0])] = tuple(int(value) for value in values[1:4])
        elif kind == "end":
            self.end = tuple(int(value) for value in values[:3])
        else:
            raise ValueError(kind)


class Results:
    def __init__(self, path):
        self.problems = []
        self.start = None
        self.cycles = {}
        self.statuses = None
        self.retries = None
        self.retried = Counter()
        self.refused = {}
        self.pools = {}
        self.owned = {}
        self.vrf_routes = {}
        self.counters = {}
        self.lookups = {}
        self.lookup_ports = {}
        self.delta_after_drain = None
        self.watchdog = None
        self.stopped = None
        self.ended = False
        self.churn = Phase()
        self.burst = Phase()
        if not path.is_file():
            self.problems.append(f"no results file {path}")
            return
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            try:
                self.parse(fields[0], [int(value) if value.isdigit() else value for value in fields[1:]])
            except (ValueError, IndexError, KeyError, TypeError):
                self.problems.append(f"unparsed results line {number}: {line[:80]}")

    def parse(self, kind, values):
        if kind == "start":
            self.start = tuple(values[:3])
        elif kind == "cycles":
            self.cycles[values[0]] = int(values[1])
        elif kind == "statuses":
            self.statuses = tuple(values[:4])
        elif kind == "retries":
            self.retries = int(values[0])
        elif kind == "retried":
            self.retried[int(values[0])] += 1
        elif kind == "refused":
            self.refused[int(values[0])] = int(values[3])
        elif kind == "pool":
            self.pools[int(values[0])] = (int(values[1]), int(values[2]))
        elif kind == "owned":
            self.owned[(int(values[0]), int(values[1]))] = (int(values[2]), int(values[3]))
        elif kind == "vrf_routes":
            self.vrf_routes[int(values[0])] = int(values[1])
        elif kind == "counter":
            self.counters[values[0]] = int(values[1])
        elif kind == "lookup":
            index, port, hit, nh, length = (int(value) for value in values[:5])
            if index in self.lookups:
                raise ValueError("lookup returned twice")
            self.lookups[index] = (port, hit, nh, length)
        elif kind == "lookup_port":
            self.lookup_ports[int(values[0])] = tuple(int(value) for value in values[1:5])
        elif kind == "delta_after_drain":
            self.delta_after_drain = int(values[0])
        elif kind == "watchdog":
            self.watchdog = (int(values[0]), int(values[1]))
        elif kind == "stopped":
            self.stopped = int(values[0])
        elif kind == "end":
            self.ended = True
        elif kind.partition("_")[0] in ("churn", "burst"):
            phase, _, item = kind.partition("_")
            getattr(self, phase).parse(item, values)
        else:
            raise ValueError(kind)


# -----------------------------------------------------------------------------
# Checks and report text
# -----------------------------------------------------------------------------


def expected_results(arguments, routes, refused):
    """The generator's expectations, or the same reference over the committed routes."""
    expected = {}
    for line in arguments.expected.read_text().splitlines():
        index, vrf, address, hit, nh, length = line.split()
        expected[int(index)] = (int(vrf), int(address, 16), int(hit), int(nh), int(length))
    if not refused:
        return expected
    committed = {
        (route["vrf"], route["len"], route["prefix"]): route["nh"]
        for index, route in enumerate(routes)
        if index not in refused
    }
    reference = Reference(committed)
    return {
        index: (vrf, address) + reference.lookup(vrf, address) for index, (vrf, address, *_) in expected.items()
    }


def phase_unfinished(lines, phase, name, failures):
    """Why the churn or the burst has no figures, or None."""
    if phase.skipped:
        failures.append(f"the {name} was skipped, because the delta buffer did not drain")
        lines.append(f"The {name} was skipped, because the delta buffer did not drain.")
        return "skipped"
    if phase.start is None or phase.end is None:
        failures.append(f"the {name} did not finish")
        lines.append(f"The {name} did not finish.")
        return "not finished"
    return None


def phase_lookups(phase, name, cycles, failures):
    """Lookups transferred, stalled port cycles and the lookup share of the churn or the burst."""
    accepted = sum(value[0] for value in phase.ports.values())
    stalls = sum(value[2] for value in phase.ports.values())
    if len(phase.ports) != NUM_PORTS:
        failures.append(f"the {name} lookups were not reported for every port")
    for port, (port_accepted, returned, _) in sorted(phase.ports.items()):
        if returned != port_accepted:
            failures.append(f"port {port} returned {returned} of {port_accepted} {name} lookups")
    share = accepted / cycles if cycles else 0.0
    if share < LOOKUP_SHARE:
        failures.append(f"lookups took {share:.4f} of the slots during the {name}")
    return accepted, stalls, share


def churn_section(lines, results, arguments, failures):
    """Refusals, retire times and lookup slots of the churn."""
    if not arguments.churn:
        lines.append("The run had no churn.")
        return ""
    unfinished = phase_unfinished(lines, results.churn, "churn", failures)
    if unfinished:
        return unfinished

    sent, refused, cycles = results.churn.end
    statuses = results.churn.statuses
    committed = [status for status in statuses if status[3] == 0]
    if len(committed) != arguments.churn:
        failures.append(f"{len(committed)} of {arguments.churn} churn commands committed")
    if refused:
        failures.append(f"{refused} churn commands refused")
    if results.churn.unretired:
        failures.append(f"{len(results.churn.unretired)} churn entries never retired")
    lines.append(
        f"After the load, {arguments.churn} commands of the IPv6 churn mix were sent one every "
        f"{arguments.period} cycles while every lookup port held its valid asserted. A refused command was "
        f"sent again in the next period. {sent} commands were sent in {cycles} cycles and {refused} were refused. "
        "Retire times run from the status cycle to the cycle the delta buffer retired the entry."
    )
    lines.append("")
    lines.append("The table gives the commands and retire times by prefix length.")
    lines.append("")
    kinds = Counter((status[1], status[2]) for status in committed)
    rows = []
    worst_target = None
    for shortest, longest in LENGTH_GROUPS:
        times = [took for length, took in results.churn.retired.values() if shortest <= length <= longest]
        count = sum(number for (opcode, length), number in kinds.items() if shortest <= length <= longest)
        name = f"/{shortest}" if shortest == longest else f"/{shortest} to /{longest}"
        worst = max(times, default=None)
        rows.append((name, count, len(times), worst if worst is not None else "-"))
        if UPDATE_LENGTHS[0] <= shortest and longest <= UPDATE_LENGTHS[1] and worst is not None:
            worst_target = max(worst_target or 0, worst)
    lines += table_text(("Lengths", "Committed", "Retired", "Worst cycles"), rows)
    if worst_target is not None and worst_target > UPDATE_LIMIT:
        failures.append(f"a churn entry of /33 to /128 retired {worst_target} cycles after its commit")
    by_opcode = Counter(OPCODES.get(status[1], status[1]) for status in committed)

    accepted, stalls, share = phase_lookups(results.churn, "churn", cycles, failures)
    lines.append("")
    lines.append(
        f"The ports transferred {accepted} lookups in the {cycles} cycles of the churn, {share:.4f} a cycle, with "
        f"{stalls} stalled port cycles. The results were checked for order only, because the table changes "
        "under them."
    )
    text = (
        f"{len(committed)} commands ({', '.join(f'{number} {name}' for name, number in sorted(by_opcode.items()))}), "
        f"{refused} refused, worst retirement {worst_target if worst_target is not None else '-'} cycles "
        f"for /33 to /128, lookup share {share:.4f}"
    )
    return text


def burst_section(lines, results, failures):
    """Retire times of the short entries committed behind a step of the long entry."""
    bound = STEP_CYCLES + BURST_SHORT * SHORT_MERGE_CYCLES
    unfinished = phase_unfinished(lines, results.burst, "burst", failures)
    if unfinished:
        return unfinished

    count, wait, _ = results.burst.start
    answered, refused, cycles = results.burst.end
    if count != BURST_SHORT + 1 or answered != count:
        failures.append(f"the burst answered {answered} of {count} commands, not {BURST_SHORT + 1}")
    if refused:
        failures.append(f"{refused} burst commands refused")
    if results.burst.unretired:
        failures.append(f"{len(results.burst.unretired)} burst entries never retired")
    statuses = {status[0]: status[1:] for status in results.burst.statuses}
    if len(statuses) != len(results.burst.statuses):
        failures.append("a burst command was answered twice")
    long_status = statuses.get(0)
    lines.append(
        f"After the churn, a /{long_status[1] if long_status else '?'} of VRF 0 was committed alone and merged in "
        f"group steps. {wait} cycles after its commit a /52 of each of the {BURST_SHORT} VRFs was sent back to "
        "back, each above the most /56 and /64 routes of its VRF, while every lookup port held its valid "
        "asserted. Retire times run from the status cycle to the cycle the delta buffer retired the entry. "
        "Entries ahead of a short entry are the other short entries that retired between its commit and its "
        "own retirement."
    )
    lines.append("")
    rows = []
    worst = None
    for index in range(1, BURST_SHORT + 1):
        status = statuses.get(index)
        retired = results.burst.retired.get(index)
        if status is None or retired is None:
            rows.append((index, status[0] if status else "-", "-", "-", "-"))
            continue
        vrf, _, _, commit = status
        finish = commit + retired[1]
        ahead = sum(
            1
            for other, (_, took) in results.burst.retired.items()
            if other not in (0, index)
            and other in statuses
            and commit < statuses[other][3] + took < finish
        )
        rows.append((index, vrf, commit, retired[1], ahead))
        if worst is None or retired[1] > worst[0]:
            worst = (retired[1], ahead, vrf)
    lines.append("The table gives each short entry's commit cycle, retire time and the entries ahead of it.")
    lines.append("")
    lines += table_text(("Seq", "VRF", "Commit cycle", "Retire cycles", "Ahead"), rows)
    if worst is None:
        failures.append("no short entry of the burst retired")
        return "no short entry retired"
    if worst[0] > bound + STEP_RETURN_CYCLES:
        failures.append(f"a short entry of the burst retired {worst[0]} cycles after its commit, over {bound}")

    accepted, _, share = phase_lookups(results.burst, "burst", cycles, failures)
    long_retired = results.burst.retired.get(0)
    lines.append("")
    lines.append(
        f"The worst short entry (VRF {worst[2]}) retired {worst[0]} cycles after its commit with {worst[1]} "
        f"entries ahead. The formula of the interface specification bounds a short entry behind one step with "
        f"{BURST_SHORT - 1} short entries ahead by {STEP_CYCLES} + {BURST_SHORT} x {SHORT_MERGE_CYCLES} = "
        f"{bound} cycles, or {bound + STEP_RETURN_CYCLES} when the step borrows a reserve page. The update figure "
        f"is {UPDATE_LIMIT} cycles. The long entry retired "
        f"{long_retired[1] if long_retired else '-'} cycles after its commit. The ports transferred {accepted} "
        f"lookups in the {cycles} cycles of the burst, {share:.4f} a cycle."
    )
    return (
        f"worst short entry {worst[0]} cycles with {worst[1]} ahead (bound {bound}, figure {UPDATE_LIMIT}), "
        f"lookup share {share:.4f}"
    )


def main():
    parser = argparse.ArgumentParser(description="IPv6 capacity run check and pool fill report")
    parser.add_argument("--routes", required=True, type=Path)
    parser.add_argument("--expected", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--log", required=True, type=Path)
    parser.add_argument("--rc", required=True, type=Path)
    parser.add_argument("--seconds", required=True, type=Path)
    parser.add_argument("--mix", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--checkers", type=int, choices=(0, 1), default=0)
    parser.add_argument("--churn", type=int, default=0, help="churn commands the run was to send after the load")
    parser.add_argument("--period", type=int, default=4000, help="cycles between churn commands")
    parser.add_argument(
        "--error-pattern",
        required=True,
        help="regular expression of a log line of a failed assertion or $error, with its place as group 1",
    )
    arguments = parser.parse_args()

    failures = []
    routes = [decode(line) for line in arguments.routes.read_text().split()]
    results = Results(arguments.results)
    failures += results.problems

    # Simulator exit, log and results file
    rc_text = arguments.rc.read_text().strip() if arguments.rc.is_file() else ""
    rc = int(rc_text) if rc_text.isdigit() else None
    seconds_text = arguments.seconds.read_text().strip() if arguments.seconds.is_file() else "?"
    log = arguments.log.read_text(errors="replace") if arguments.log.is_file() else ""
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", log, re.MULTILINE)
    errors = Counter(match.group(1).strip() for match in re.finditer(arguments.error_pattern, log, re.MULTILINE))
    suppressed = re.findall(r"^capacity: (\d+) further error lines of (.+)$", log, re.MULTILINE)
    for count, place in suppressed:
        errors[place] += int(count)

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
    if errors:
        failures.append(f"{sum(errors.values())} error lines in the simulation log")

    # Load
    count, lookup_count, occupancy = results.start or (0, 0, 0)
    if count != len(routes):
        failures.append(f"the run loaded {count} of the {len(routes)} routes generated")
    if results.statuses is None:
        failures.append("the load did not finish")
    statuses = results.statuses or (0, 0, 0, 0)
    if results.refused:
        failures.append(f"{len(results.refused)} of {count} commands refused after their retries")
    if results.retries is None or results.retries != sum(results.retried.values()):
        failures.append(f"the run counted {results.retries} retries and listed {sum(results.retried.values())}")
    if results.delta_after_drain:
        failures.append(f"the delta buffer held {results.delta_after_drain} entries after the drain")

    lines = ["IPv6 capacity run report", "========================", ""]
    lines.append(
        f"The run loaded {count} prefixes of the enterprise IPv6 mix into the full lpm6 build "
        f"(16 VRFs, full pools) through the command stream, with at most {occupancy} delta entries and "
        "commands in flight. A command answered full while other holds were pending was sent again 256 "
        "cycles after the last full answer, and after eight tries alone into an empty delta buffer, where a "
        "full answer is final. The pool registers were read after the delta buffer had drained. The "
        f"simulation took {seconds_text} s."
    )

    section(lines, "1. Statuses")
    final = Counter(results.refused.values())
    final[0] = count - len(results.refused)
    lines.append("The table counts every status the run received and the final answer of each command.")
    lines.append("")
    rows = [
        (name, statuses[code], final[code] if results.statuses else "-")
        for code, name in enumerate(STATUS_NAMES)
    ]
    lines += table_text(("Status", "Received", "Final"), rows)
    lines.append("")
    lines.append(
        f"{results.retries} full answers were retried, for {len(results.retried)} distinct commands "
        f"(at most {max(results.retried.values(), default=0)} retries of one command)."
    )
    for name in ("STS_OK", "STS_QUOTA", "STS_FULL", "STS_MALFORMED"):
        code = STATUS_NAMES.index(name[4:].lower())
        if results.counters.get(name) != statuses[code]:
            failures.append(f"{name} reads {results.counters.get(name)}, {statuses[code]} such statuses were seen")
    if results.refused:
        lines.append("")
        lines.append("The first commands refused after their retries are listed below.")
        lines.append("")
        rows = []
        for index in sorted(results.refused)[:LISTED]:
            route = routes[index]
            rows.append(
                (
                    index,
                    route["vrf"],
                    f"{route['prefix']:032x}/{route['len']}",
                    STATUS_NAMES[results.refused[index]],
                )
            )
        lines += table_text(("Seq", "VRF", "Prefix", "Status"), rows)

    # Pool fill
    section(lines, "2. Pool fill")
    lines.append(
        "The table gives every pool's pages, the pages owned and held by all VRFs together, the free pages "
        f"and the fill (owned over pages). A pool passes when at least {FREE_SHARE:.0%} of its pages are free."
    )
    lines.append("")
    rows = []
    short = []
    for pool in range(NUM_POOLS):
        if pool not in results.pools:
            failures.append(f"pool {pool_name(pool)} was not read")
            continue
        pages, free = results.pools[pool]
        owned = sum(results.owned.get((pool, vrf), (0, 0))[0] for vrf in range(NUM_VRF))
        held = sum(results.owned.get((pool, vrf), (0, 0))[1] for vrf in range(NUM_VRF))
        if any((pool, vrf) not in results.owned for vrf in range(NUM_VRF)):
            failures.append(f"pool {pool_name(pool)} lacks the usage of some VRF")
        fill = owned / pages if pages else 1.0
        verdict = "ok" if free >= FREE_SHARE * pages else "short"
        if verdict == "short":
            short.append((pool_name(pool), pages, owned, free))
        rows.append((pool_name(pool), pages, owned, held, free, f"{100 * fill:.1f} %", verdict))
    lines += table_text(("Pool", "Pages", "Owned", "Held", "Free", "Fill", "Verdict"), rows)
    lines.append("")
    lines.append(
        f"{len(results.retried)} commands of the load were answered full while other holds were pending "
        f"({results.retries} full answers in all) and were sent again."
    )
    if short:
        failures.append(f"{len(short)} pools keep less than a quarter free: {', '.join(name for name, *_ in short)}")
        lines.append("")
        lines.append(
            "These pools keep less than a quarter of their pages free and would need resizing: "
            + ", ".join(f"{name} ({owned} of {pages} pages owned, {free} free)" for name, pages, owned, free in short)
            + "."
        )

    lines.append("")
    lines.append("The table gives the pages each VRF owns in every pool that it uses.")
    lines.append("")
    used = [pool for pool in range(NUM_POOLS) if any(results.owned.get((pool, vrf), (0, 0))[0] for vrf in range(NUM_VRF))]
    rows = [
        (vrf, results.vrf_routes.get(vrf, "-"))
        + tuple(results.owned.get((pool, vrf), ("-",))[0] for pool in used)
        for vrf in range(NUM_VRF)
    ]
    lines += table_text(("VRF", "Routes") + tuple(pool_name(pool) for pool in used), rows)
    loaded_by_vrf = Counter(route["vrf"] for index, route in enumerate(routes) if index not in results.refused)
    for vrf in range(NUM_VRF):
        if results.vrf_routes.get(vrf) != loaded_by_vrf[vrf]:
            failures.append(f"VRF_ROUTES[{vrf}] reads {results.vrf_routes.get(vrf)}, {loaded_by_vrf[vrf]} committed")
    if results.counters.get("MERGES") != statuses[0]:
        failures.append(f"MERGES reads {results.counters.get('MERGES')} after {statuses[0]} ok statuses")

    # Lookups
    section(lines, "3. Lookups")
    expected = expected_results(arguments, routes, results.refused)
    mismatches = []
    for index in sorted(expected):
        vrf, address, *want = expected[index]
        seen = results.lookups.get(index)
        if seen is None or tuple(seen[1:]) != tuple(want) and not (want[0] == 0 and seen[1] == 0):
            mismatches.append((index, vrf, address, tuple(want), seen[1:] if seen else None))
    if len(expected) != lookup_count:
        failures.append(f"{len(expected)} expected results for {lookup_count} lookups")
    if mismatches:
        failures.append(f"{len(mismatches)} of {len(expected)} lookups differ from the reference")
    hits = sum(1 for value in expected.values() if value[2])
    lines.append(
        f"{len(expected)} lookups were sent on the four ports at once after the load, every port holding its "
        f"valid asserted. Each result was checked against the longest match over the committed routes, "
        f"computed by the generator. {hits} lookups were expected to hit, and {len(mismatches)} results differed."
    )
    lines.append("")
    lines.append(
        "The table gives each port's lookups, the cycles from its first transfer to its last and the cycles in "
        "which its valid was asserted and no request was taken. The four ports share one lookup slot a cycle, "
        "and each port's first transfers fill its request queue."
    )
    lines.append("")
    rows = []
    accepted = 0
    span = 0
    for port in range(NUM_PORTS):
        if port not in results.lookup_ports:
            failures.append(f"port {port} reported no lookups")
            continue
        issued, returned, port_span, stalls = results.lookup_ports[port]
        accepted += issued
        span = max(span, port_span)
        rows.append((port, issued, returned, port_span, stalls))
        if returned != issued:
            failures.append(f"port {port} returned {returned} of {issued} lookups")
        if results.counters.get(f"LOOKUPS{port}") != issued:
            failures.append(f"LOOKUPS[{port}] reads {results.counters.get(f'LOOKUPS{port}')}, {issued} accepted")
    lines += table_text(("Port", "Transferred", "Returned", "Cycles", "Stalls"), rows)
    if span:
        lines.append("")
        lines.append(f"The ports together transferred {accepted / span:.3f} lookups a cycle ({accepted} in {span} cycles).")
    if mismatches:
        lines.append("")
        lines.append("The first differing lookups are listed below.")
        lines.append("")
        rows = [
            (index, vrf, f"{address:032x}", "/".join(map(str, want)), "/".join(map(str, seen)) if seen else "none")
            for index, vrf, address, want, seen in mismatches[:LISTED]
        ]
        lines += table_text(("Lookup", "VRF", "Address", "Expected hit/nh/len", "Seen hit/nh/len"), rows)

    # Churn
    section(lines, "4. Sustained churn")
    churn_line = churn_section(lines, results, arguments, failures)

    # Burst
    section(lines, "5. Burst behind a long entry")
    burst_line = burst_section(lines, results, failures)

    # Log errors
    section(lines, "6. Errors in the log")
    if not arguments.checkers:
        lines.append("The bound checkers were not compiled into this run. The RAM model's read check was.")
    if errors:
        lines.append("The simulation log holds the error lines below, counted by place.")
        lines.append("")
        lines += table_text(("Count", "Place"), [(number, place) for place, number in errors.most_common()])
    else:
        lines.append("The simulation log holds no error line.")

    # Verdict
    section(lines, "7. Verdict")
    if results.ended and statuses[0] == count and not results.refused and not short:
        lines.append(
            f"All {count} prefixes fit the default pools with a quarter of every pool free. "
            f"{len(results.retried)} commands were answered full while other holds were pending and went again."
        )
    else:
        lines.append(f"The run does not show that the {len(routes)} prefixes fit the default pools.")
    if churn_line:
        lines += ["", f"Sustained churn: {churn_line}"]
    lines += ["", f"Burst: {burst_line}"]
    if failures:
        lines += ["", "The run failed these checks:", ""]
        lines += [f"* {failure}" for failure in failures]
    else:
        lines += ["", "Every check passed."]
    lines += ["", "Mix", "---", "", arguments.mix.read_text() if arguments.mix.is_file() else "no mix summary"]

    arguments.out.write_text("\n".join(lines) + "\n")
    print(f"capacity: report in {arguments.out}")
    if churn_line:
        print(f"capacity: churn {churn_line}")
    print(f"capacity: burst {burst_line}")
    for failure in failures:
        print(f"capacity: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
