#!/usr/bin/env python3
# =============================================================================
# check_layout.py : routed layout sign-off figures
# =============================================================================

import json
import re
import sys
from pathlib import Path

CHECKS = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC violations", lambda value: value == 0),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna violating nets", lambda value: value == 0),
    ("6_report.json", "finish__timing__setup__ws", "worst setup slack (ps)", lambda value: value >= 0),
    ("6_report.json", "finish__timing__hold__ws", "worst hold slack (ps)", lambda value: value >= 0),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "setup violations", lambda value: value == 0),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "hold violations", lambda value: value == 0),
]

CELL_KEYS = (
    "finish__design__instance__count__stdcell",
    "finish__design__instance__count__class:tap_cell",
    "finish__design__instance__count__macros",
)


def port_latency(sdc):
    """Early and late source latency of the port clock, from the SDC's own variables."""
    values = dict(re.findall(r"^set\s+port_latency_(early|late)\s+([-\d.]+)", sdc.read_text(), re.M))
    if set(values) != {"early", "late"}:
        return None
    return float(values["early"]), float(values["late"])


def corner_lines(work, span):
    """Worst path of each group and the clock latency at each corner, as the layout flow reported them.

    The routed tree must reach every flop within the port clock's span, at
    both corners, or some port checks may be optimistic.
    """
    reports = sorted(work.glob("reports/*/*/base/6_corners.rpt"))
    if len(reports) != 1:
        print(f"FAIL corner report: no 6_corners.rpt under {work}/reports")
        return 1
    corner = None
    group = None
    latency = None
    found = 0
    failed = 0
    trees = 0
    for line in reports[0].read_text().splitlines():
        words = line.split()
        if line.startswith("corner "):
            corner = words[1]
        elif " group " in line:
            group = line.replace("_delay/", " ").replace(" group", "")
        elif line.startswith("rise -> rise"):
            latency = "rise"
        elif latency == "rise" and line.strip().endswith(" latency") and len(words) == 3:
            print(f"INFO corner {corner} clock latency, macros included: {words[0]} to {words[1]} ps")
            latency = None
        elif line.startswith("flop clock arrival ") and len(words) == 5:
            soonest, last = float(words[3]), float(words[4])
            inside = span[0] <= soonest and last <= span[1]
            failed += not inside
            trees += 1
            print(f"{'PASS' if inside else 'FAIL'} flop clock arrival over both corners: {words[3]} to {words[4]} ps, "
                  f"port clock span {span[0]:g} to {span[1]:g} ps")
        elif words and words[-1] in ("(MET)", "(VIOLATED)"):
            print(f"INFO corner {corner} {group}: slack {words[-2]} ps at {words[0]}")
            found += 1
    if corner is None or found == 0 or trees == 0:
        print(f"FAIL corner report: no corner, path or flop clock arrival in {reports[0]}")
        return 1
    return failed


def main():
    work = Path(sys.argv[1])
    span = port_latency(Path(sys.argv[2]))
    if span is None:
        print(f"check_layout: no port_latency_early and port_latency_late in {sys.argv[2]}")
        return 1
    logs = sorted(work.glob("logs/*/*/base"))
    if len(logs) != 1:
        print(f"check_layout: expected one log folder under {work}/logs, found {len(logs)}")
        return 1
    failed = 0

    # The flow stops before the final netlist if any net is left unrouted
    routed = sorted(work.glob("results/*/*/base/6_final.v"))
    if len(routed) != 1 or routed[0].stat().st_size == 0:
        print(f"FAIL routed netlist: no 6_final.v under {work}/results")
        failed += 1
    else:
        print(f"PASS routed netlist: {routed[0]}")

    failed += corner_lines(work, span)

    report = logs[0] / "6_report.json"
    metrics = json.loads(report.read_text()) if report.is_file() else {}
    cells = [metrics.get(key) for key in CELL_KEYS]
    if None in cells:
        print(f"FAIL cell count: {', '.join(CELL_KEYS)} missing from {report}")
        failed += 1
    else:
        print(f"INFO routed cells without fill and taps: {cells[0] - cells[1]}, macros {cells[2]}")

    for file_name, key, label, accept in CHECKS:
        path = logs[0] / file_name
        metrics = json.loads(path.read_text()) if path.is_file() else {}
        if key not in metrics:
            print(f"FAIL {label}: {key} missing from {path}")
            failed += 1
            continue
        ok = accept(metrics[key])
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {label}: {metrics[key]}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
