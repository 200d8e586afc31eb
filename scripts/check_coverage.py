#!/usr/bin/env python3
# =============================================================================
# check_coverage.py : line, branch and cover point goals
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

KINDS = ("line", "branch")
COVER_LINE = re.compile(r"^(hit|listed|missed) (cover\.\S+) (\d+) (\S+:\d+)$")
TOTAL_LINE = re.compile(r"^total (\d+) hit, (\d+) listed, (\d+) missed, (\d+) points$")


def check_figures(summary, goal):
    text = summary.read_text() if summary.is_file() else ""
    failed = 0
    for kind in KINDS:
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", text, re.MULTILINE)
        if not match:
            print(f"FAIL {kind}: no figure in {summary}")
            failed += 1
            continue
        percent, covered, total = float(match[1]), int(match[2]), int(match[3])
        ok = total > 0 and percent >= goal
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {kind}: {percent:.1f}% ({covered}/{total}), goal {goal:.0f}%")
    return failed


def check_covers(path):
    """Every cover point is hit or listed as a known issue, and every line of the file parses."""
    if not path.is_file():
        print(f"FAIL cover: no cover point verdicts in {path}")
        return 1
    counts = {"hit": 0, "listed": 0, "missed": 0}
    total = None
    failed = 0
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        cover = COVER_LINE.match(line)
        if cover:
            counts[cover[1]] += 1
            if cover[1] == "missed":
                print(f"FAIL cover: {cover[2]} ({cover[4]}) is hit by no run")
                failed += 1
            continue
        summary = TOTAL_LINE.match(line)
        if summary and total is None:
            total = tuple(int(value) for value in summary.groups())
            continue
        print(f"FAIL cover: {path}:{number} does not parse")
        failed += 1
    if total is None:
        print(f"FAIL cover: no total in {path}")
        return failed + 1
    points = sum(counts.values())
    if total != (counts["hit"], counts["listed"], counts["missed"], points) or points == 0:
        print(f"FAIL cover: the total of {path} does not match its {points} points")
        return failed + 1
    if not failed:
        print(f"PASS cover: {counts['hit']}/{points} points hit, {counts['listed']} listed as known issues")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--covers", type=Path, required=True, help="cover point verdicts")
    parser.add_argument("summary", type=Path)
    args = parser.parse_args()

    failed = check_figures(args.summary, args.goal)
    failed += check_covers(args.covers)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
