#!/usr/bin/env python3
# =============================================================================
# check_layout.py : routed layout sign-off figures
# =============================================================================

import json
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


def corner_lines(work):
    """Worst path of each group and the clock latency at each corner, as the layout flow reported them."""
    reports = sorted(work.glob("reports/*/*/base/6_corners.rpt"))
    if len(reports) != 1:
        print(f"FAIL corner report: no 6_corners.rpt under {work}/reports")
        return 1
    corner = None
    group = None
    latency = None
    found = 0
    for line in reports[0].read_text().splitlines():
        words = line.split()
        if line.startswith("corner "):
            corner = words[1]
        elif " group " in line:
            group = line.replace("_delay/", " ").replace(" group", "")
        elif line.startswith("rise -> rise"):
            latency = "rise"
        elif latency == "rise" and line.strip().endswith(" latency") and len(words) == 3:
            print(f"INFO corner {corner} clock latency: {words[0]} to {words[1]} ps")
            latency = None
        elif words and words[-1] in ("(MET)", "(VIOLATED)"):
            print(f"INFO corner {corner} {group}: slack {words[-2]} ps at {words[0]}")
            found += 1
    if corner is None or found == 0:
        print(f"FAIL corner report: no corner or path in {reports[0]}")
        return 1
    return 0


def main():
    work = Path(sys.argv[1])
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

    failed += corner_lines(work)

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
